# ============================================================================
# m29.eqy
# Mutant m29 against the clean shaper port stage
# ============================================================================

# A difference equal to the most negative level returns that level on
# either branch, so moving it to the saturating branch changes nothing.

[gold]
read_slang -D SYNTHESIS --top bqt_shp_port gold/common/bqt_pkg.sv gold/shp/bqt_shp_port.sv
prep -top bqt_shp_port

[gate]
read_slang -D SYNTHESIS --top bqt_shp_port rtl/common/bqt_pkg.sv rtl/shp/bqt_shp_port.sv
prep -top bqt_shp_port

[strategy sat]
use sat
depth 5
