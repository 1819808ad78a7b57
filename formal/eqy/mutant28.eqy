# Row 28: group clamp in krn_ingress_parse, > to >=

[gold]
read_slang -D SYNTHESIS -I rtl/common -I rtl/ingress rtl/common/krn_pkg.sv rtl/ingress/krn_ingress_parse.sv formal/eqy/krn_eqy_ingress_parse.sv --top krn_eqy_ingress_parse
prep -top krn_eqy_ingress_parse

[gate]
read_slang -D SYNTHESIS -I build/eqy/mutant28/rtl/common -I build/eqy/mutant28/rtl/ingress build/eqy/mutant28/rtl/common/krn_pkg.sv build/eqy/mutant28/rtl/ingress/krn_ingress_parse.sv formal/eqy/krn_eqy_ingress_parse.sv --top krn_eqy_ingress_parse
prep -top krn_eqy_ingress_parse

[partition *]
merge *

[strategy sat]
use sat
depth 5
