# ============================================================================
# m31.eqy
# Mutant m31 against the clean WRED stage
# ============================================================================

# At a weight of exactly 8 both branches shift the count by zero, and the
# count mask is zero, so the carry is (s2_low == 0) on either branch. The
# mask is kept inside the carry partitions, where its tie to the weight shows.

[gold]
read_slang -D SYNTHESIS --top bqt_adm_wred gold/common/bqt_pkg.sv gold/adm/bqt_adm_wred.sv
prep -top bqt_adm_wred

[gate]
read_slang -D SYNTHESIS --top bqt_adm_wred rtl/common/bqt_pkg.sv rtl/adm/bqt_adm_wred.sv
prep -top bqt_adm_wred

[match bqt_adm_wred]
gold-nomatch s2_count_mask

[strategy sat]
use sat
depth 5
