rtl/bg_pkg.sv
-f rtl/lib.f
rtl/acq/bg_acq_pkg.sv
rtl/acq/bg_acq_null.sv
rtl/acq/bg_acq_fold.sv
rtl/acq/bg_acq_seq.sv
rtl/acq/bg_acq_accum.sv
rtl/acq/bg_acq_peak.sv
rtl/acq/bg_acq_handoff.sv
rtl/acq/bg_acq.sv
