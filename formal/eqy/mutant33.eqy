# Row 33: refresh interval minimum in krn_pfc_tx, < to <=

[gold]
read_slang -D SYNTHESIS -I rtl/common -I rtl/pfc rtl/common/krn_pkg.sv rtl/pfc/krn_pfc_tx.sv formal/eqy/krn_eqy_pfc_tx.sv --top krn_eqy_pfc_tx
prep -top krn_eqy_pfc_tx

[gate]
read_slang -D SYNTHESIS -I build/eqy/mutant33/rtl/common -I build/eqy/mutant33/rtl/pfc build/eqy/mutant33/rtl/common/krn_pkg.sv build/eqy/mutant33/rtl/pfc/krn_pfc_tx.sv formal/eqy/krn_eqy_pfc_tx.sv --top krn_eqy_pfc_tx
prep -top krn_eqy_pfc_tx

[partition *]
merge *

[strategy sat]
use sat
depth 5
