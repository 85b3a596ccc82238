# The fault runs the saturation loop once past the last loop index; the extra write is out of range and
# changes nothing. Gold is the unit as written, gate the same unit with the fault applied.
[gold]
read_slang {pkg} {gold} --top bg_fe_dc
prep -top bg_fe_dc
async2sync

[gate]
read_slang {pkg} {gate} --top bg_fe_dc
prep -top bg_fe_dc
async2sync

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
