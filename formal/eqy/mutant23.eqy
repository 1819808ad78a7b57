# Row 23: capture of the input beat in krn_ingress_rx, && to ||

[gold]
read_slang -D SYNTHESIS -I rtl/common -I rtl/ingress rtl/common/krn_pkg.sv rtl/ingress/krn_ingress_rx.sv formal/eqy/krn_eqy_ingress_rx.sv --top krn_eqy_ingress_rx
prep -top krn_eqy_ingress_rx

[gate]
read_slang -D SYNTHESIS -I build/eqy/mutant23/rtl/common -I build/eqy/mutant23/rtl/ingress build/eqy/mutant23/rtl/common/krn_pkg.sv build/eqy/mutant23/rtl/ingress/krn_ingress_rx.sv formal/eqy/krn_eqy_ingress_rx.sv --top krn_eqy_ingress_rx
prep -top krn_eqy_ingress_rx

# The input register differs while its valid flag is low, so it and its flag stay inside
# the partition and are compared only through the decoded beat that follows them.
[match *]
gold-nomatch u_rx.s0_*

[partition *]
merge *

[strategy sat]
use sat
depth 5
