# M52: inner maximum of a lane pair taken on >= in place of >, against the original
#
# On a tie both compares give the same power, so the pair maximum and
# everything after it are unchanged. We read the link noise and antenna noise
# submodules as black boxes with shared outputs, because both copies are the
# same file and every input of theirs is a port or a matched register here.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --blackboxed-module tce_tapdet_noise --blackboxed-module tce_tapdet_antenna --top tce_tapdet rtl/tce_pkg.sv rtl/tce_tapdet_div.sv rtl/tce_tapdet_noise.sv rtl/tce_tapdet_antenna.sv rtl/tce_tapdet.sv
prep -top tce_tapdet
flatten

[gate]
read_slang -D SYNTHESIS --ignore-assertions --blackboxed-module tce_tapdet_noise --blackboxed-module tce_tapdet_antenna --top tce_tapdet rtl/tce_pkg.sv rtl/tce_tapdet_div.sv rtl/tce_tapdet_noise.sv rtl/tce_tapdet_antenna.sv build/equiv/M52/rtl/tce_tapdet.sv
prep -top tce_tapdet
flatten

[strategy sat]
use sat
depth 1
