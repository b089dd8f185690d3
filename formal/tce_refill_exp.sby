# LS and feed exponents of tce_refill from the ranges of its inputs (k-induction, unbounded)
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --top tce_refill_exp_formal tce_pkg.sv tce_refill_pkg.sv tce_refill_jobs.sv tce_refill_exp_formal.sv
read_slang --top tce_refill_exp_check tce_pkg.sv tce_refill_pkg.sv tce_refill_exp_check.sv
prep -top tce_refill_exp_check

[files]
rtl/tce_pkg.sv
rtl/tce_refill_pkg.sv
rtl/tce_refill_jobs.sv
formal/tce_refill_exp_formal.sv
formal/tce_refill_exp_check.sv
