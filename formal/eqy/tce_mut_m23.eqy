# M23: reset value of peak_last_r in tce_xform_reorder, against the original
#
# We leave the block-maximum registers unmatched, so the partition that forms
# shift_r holds both copies of them and PDR proves it sequentially. Matching
# them would cut the path from reset that makes the two reset values agree:
# right after reset gather_r and peak_r are zero, so peak_last_r = 1 loads a
# zero block_peak_r that the original already holds. The register files are
# black boxes, so their ports are compared and their outputs are shared.

[gold]
read_verilog -lib formal/eqy/tce_mut_macros.v
read_slang -D SYNTHESIS --ignore-assertions --top tce_xform_reorder rtl/tce_pkg.sv rtl/tce_xform_pkg.sv rtl/tce_rf_2p.sv rtl/tce_xform_reorder.sv
prep -top tce_xform_reorder
flatten

[gate]
read_verilog -lib formal/eqy/tce_mut_macros.v
read_slang -D SYNTHESIS --ignore-assertions --top tce_xform_reorder rtl/tce_pkg.sv rtl/tce_xform_pkg.sv rtl/tce_rf_2p.sv build/equiv/M23/rtl/tce_xform_reorder.sv
prep -top tce_xform_reorder
flatten

[match *]
gold-nomatch peak_r
gold-nomatch peak_last_r
gold-nomatch gather_r
gold-nomatch block_peak_r
gate-nomatch peak_r
gate-nomatch peak_last_r
gate-nomatch gather_r
gate-nomatch block_peak_r

# One partition per bus rather than per bit
[collect *]
group write_data*
group read_data*
group write_addr*
group g_bank*
group stage2_data_r*
group o_data*
group read_tag_r*
group o_tag*
group read_addr*

[strategy pdr]
use sby
engine abc pdr
