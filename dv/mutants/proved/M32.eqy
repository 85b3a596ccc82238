# The fault runs the length scan once past the top bit of largest_q; that read is out of range and
# its if never assigns, so the scan is unchanged. Gold is the unit as written, gate the same unit
# with the fault applied; the library modules are the same on both sides.
[gold]
read_slang {pkg} {root}/rtl/lib/bg_cordic_atan_pkg.sv {root}/rtl/lib/bg_cordic.sv {root}/rtl/lib/bg_fifo.sv {root}/rtl/lib/bg_ram_tp.sv {root}/rtl/ppm/bg_ppm_pkg.sv {gold} --top bg_ppm
prep -top bg_ppm
memory_map
async2sync

[gate]
read_slang {pkg} {root}/rtl/lib/bg_cordic_atan_pkg.sv {root}/rtl/lib/bg_cordic.sv {root}/rtl/lib/bg_fifo.sv {root}/rtl/lib/bg_ram_tp.sv {root}/rtl/ppm/bg_ppm_pkg.sv {gate} --top bg_ppm
prep -top bg_ppm
memory_map
async2sync

# The many identical partitions go through the fast SAT strategy; what it leaves goes to sby
[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
