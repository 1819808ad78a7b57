# Row 7: width of the dec_total cast in krn_adm_pool

[gold]
read_slang -D SYNTHESIS -I rtl/common rtl/common/krn_pkg.sv rtl/admission/krn_adm_pool.sv formal/eqy/krn_eqy_adm_pool.sv --top krn_eqy_adm_pool
prep -top krn_eqy_adm_pool

[gate]
read_slang -D SYNTHESIS -I build/eqy/mutant7/rtl/common build/eqy/mutant7/rtl/common/krn_pkg.sv build/eqy/mutant7/rtl/admission/krn_adm_pool.sv formal/eqy/krn_eqy_adm_pool.sv --top krn_eqy_adm_pool
prep -top krn_eqy_adm_pool

[partition *]
merge *

[strategy sat]
use sat
depth 5
