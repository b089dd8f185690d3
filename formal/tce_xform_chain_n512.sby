# Engine contract at N = 512, with the stages replaced by the models that tce_xform_stages and tce_xform_reorder prove: whole blocks in order with their tags, each starting exactly 151 cycles after its first input word (limit 160) (k-induction, unbounded)
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_chain_formal -G N_LOG=3 tce_pkg.sv tce_xform_pkg.sv tce_xform_models.sv tce_xform_stand_ins.sv tce_xform.sv tce_xform_chain_formal.sv
read_slang --top tce_xform_chain_check tce_pkg.sv tce_formal_start.sv tce_formal_check.sv tce_xform_chain_check.sv
prep -top tce_xform_chain_check
flatten
memory_map
opt -fast

[files]
rtl/tce_pkg.sv
rtl/tce_xform_pkg.sv
rtl/tce_xform.sv
formal/tce_formal_start.sv
formal/tce_formal_check.sv
formal/tce_xform_models.sv
formal/tce_xform_stand_ins.sv
formal/tce_xform_chain_formal.sv
formal/tce_xform_chain_check.sv
