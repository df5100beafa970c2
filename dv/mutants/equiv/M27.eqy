# The clamp to a full CTU row gives 64 either way when exactly 64 columns are left
[gold]
read_slang --ignore-assertions gold/tme_pkg.sv gold/tme_hv_intake.sv --top tme_hv_intake
prep -top tme_hv_intake

[gate]
read_slang --ignore-assertions rtl/tme_pkg.sv rtl/tme_hv_intake.sv --top tme_hv_intake
prep -top tme_hv_intake

# One partition for the whole module, because several thousand small ones took most of the CI run
[partition *]
merge *

[strategy sat]
use sat
depth 5
