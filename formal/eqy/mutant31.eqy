# Row 31: wait flag cleared at issue in krn_ingress_parse, 0 to 1

[gold]
read_slang -D SYNTHESIS -I rtl/common -I rtl/ingress rtl/common/krn_pkg.sv rtl/ingress/krn_ingress_parse.sv formal/eqy/krn_eqy_ingress_parse.sv --top krn_eqy_ingress_parse
prep -top krn_eqy_ingress_parse

[gate]
read_slang -D SYNTHESIS -I build/eqy/mutant31/rtl/common -I build/eqy/mutant31/rtl/ingress build/eqy/mutant31/rtl/common/krn_pkg.sv build/eqy/mutant31/rtl/ingress/krn_ingress_parse.sv formal/eqy/krn_eqy_ingress_parse.sv --top krn_eqy_ingress_parse
prep -top krn_eqy_ingress_parse

[partition *]
merge *

[strategy sat]
use sat
depth 5
