# The fault also captures last_y_q, last_diff_q and tail_sub_q on beats that are not the last
# one, and while s4_last_q is set with no valid beat. The pair is read only in the cycle after a
# valid last beat (tail_q), when both sides have just loaded the same values, and s4_y_q, prev_y_q
# and s4_sub_q change only with a valid beat. The three registers and tail_q are left unmatched,
# so that the proof runs through them by induction. Gold is the module as written, gate the same
# module with the fault.
[gold]
read_slang {pkg} {root}/rtl/ecd/bg_ecd_tbl_pkg.sv {root}/rtl/ecd/bg_ecd_pkg.sv {root}/rtl/ecd/bg_ecd_acc.sv {gold} --top bg_ecd_point
prep -top bg_ecd_point
memory_map
async2sync

[gate]
read_slang {pkg} {root}/rtl/ecd/bg_ecd_tbl_pkg.sv {root}/rtl/ecd/bg_ecd_pkg.sv {root}/rtl/ecd/bg_ecd_acc.sv {gate} --top bg_ecd_point
prep -top bg_ecd_point
memory_map
async2sync

[match *]
gold-nomatch last_y_q
gold-nomatch last_diff_q
gold-nomatch tail_sub_q
gold-nomatch tail_q

# Most partitions fall to the fast SAT strategy; what it leaves goes to sby
[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
