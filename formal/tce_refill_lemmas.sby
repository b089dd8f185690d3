# Lemmas of the refill contract proofs: pipeline places by age, job ring, block order and schedule (k-induction, unbounded)
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top tce_refill_formal tce_pkg.sv tce_refill_pkg.sv tce_refill_jobs.sv tce_refill_reader.sv tce_refill_front.sv tce_refill_interp.sv tce_refill_threshold.sv tce_refill_excise.sv tce_refill_forward.sv tce_refill.sv tce_refill_formal.sv
read_slang -D CHECK_LEMMA --top tce_refill_check tce_pkg.sv tce_refill_pkg.sv tce_refill_check.sv
prep -top tce_refill_check
flatten
memory_map
opt -fast

[files]
rtl/tce_pkg.sv
rtl/tce_refill_pkg.sv
rtl/tce_refill_jobs.sv
rtl/tce_refill_reader.sv
rtl/tce_refill_front.sv
rtl/tce_refill_interp.sv
rtl/tce_refill_threshold.sv
rtl/tce_refill_excise.sv
rtl/tce_refill_forward.sv
rtl/tce_refill.sv
formal/tce_refill_formal.sv
formal/tce_refill_check.sv
