# The fault sits in the front end's branch for the build without the E channel, so both sides are
# elaborated with the reduced build's configuration. There e_bb_valid drives nothing but the
# unused-signal reduction. The submodules, read from the same files on both sides, are kept as
# black boxes, so the proof covers bg_fe's own logic for any behaviour of theirs. Gold is the
# module as written, gate the same module with the fault.
[gold]
read_slang --keep-hierarchy -G CFG=bg_pkg::BG_CFG_REDUCED -D SYNTHESIS {pkg} {root}/rtl/lib/bg_ram_tp.sv {root}/rtl/lib/bg_fifo.sv {root}/rtl/lib/macros/fakeram7_128x64.sv {root}/rtl/lib/macros/fakeram7_2048x39.sv {root}/rtl/lib/macros/fakeram7_256x256.sv {root}/rtl/lib/macros/fakeram7_256x32.sv {root}/rtl/lib/macros/fakeram7_64x256.sv {root}/rtl/lib/macros/fakeram_256x128.sv {root}/rtl/lib/macros/fakeram_256x64.sv {root}/rtl/lib/macros/fakeram_512x8.sv {root}/rtl/lib/macros/fakeregfile_128x64.sv {root}/rtl/lib/macros/fakeregfile_32x46.sv {root}/rtl/lib/macros/fakeregfile_64x64.sv {root}/rtl/fe/bg_fe_dc.sv {root}/rtl/fe/bg_fe_mix.sv {root}/rtl/fe/bg_fe_fir.sv {gold} --top bg_fe
blackbox bg_fe_dc* bg_fe_mix* bg_fe_fir* bg_fifo*
prep -top bg_fe
memory_map
async2sync

[gate]
read_slang --keep-hierarchy -G CFG=bg_pkg::BG_CFG_REDUCED -D SYNTHESIS {pkg} {root}/rtl/lib/bg_ram_tp.sv {root}/rtl/lib/bg_fifo.sv {root}/rtl/lib/macros/fakeram7_128x64.sv {root}/rtl/lib/macros/fakeram7_2048x39.sv {root}/rtl/lib/macros/fakeram7_256x256.sv {root}/rtl/lib/macros/fakeram7_256x32.sv {root}/rtl/lib/macros/fakeram7_64x256.sv {root}/rtl/lib/macros/fakeram_256x128.sv {root}/rtl/lib/macros/fakeram_256x64.sv {root}/rtl/lib/macros/fakeram_512x8.sv {root}/rtl/lib/macros/fakeregfile_128x64.sv {root}/rtl/lib/macros/fakeregfile_32x46.sv {root}/rtl/lib/macros/fakeregfile_64x64.sv {root}/rtl/fe/bg_fe_dc.sv {root}/rtl/fe/bg_fe_mix.sv {root}/rtl/fe/bg_fe_fir.sv {gate} --top bg_fe
blackbox bg_fe_dc* bg_fe_mix* bg_fe_fir* bg_fifo*
prep -top bg_fe
memory_map
async2sync

# The faulted net and the constant it shares a driver with are left unmatched, so that only the
# outputs and the remaining matched nets must agree
[match *]
gold-nomatch e_bb_valid
gold-nomatch e_acq_valid

[strategy sat]
use sat
depth 5
