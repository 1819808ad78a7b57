# Row 13: group clamp in krn_adm_group, > to >=

[gold]
read_slang -D SYNTHESIS -I rtl/common rtl/common/krn_pkg.sv rtl/admission/krn_adm_group.sv formal/eqy/krn_eqy_adm_group.sv --top krn_eqy_adm_group
prep -top krn_eqy_adm_group

[gate]
read_slang -D SYNTHESIS -I build/eqy/mutant13/rtl/common build/eqy/mutant13/rtl/common/krn_pkg.sv build/eqy/mutant13/rtl/admission/krn_adm_group.sv formal/eqy/krn_eqy_adm_group.sv --top krn_eqy_adm_group
prep -top krn_eqy_adm_group

[partition *]
merge *

[strategy sat]
use sat
depth 5
