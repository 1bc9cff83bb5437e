# ============================================================================
# m28.eqy
# Mutant m28 against the clean shaper register block
# ============================================================================

# The setting is read only in the branch that assigns it, so its default
# never reaches the read data. The banks and the port stage are the same on
# both sides and are left as black boxes. The proof runs at 2 ports, 4 sites,
# 8 services, 2 banks of 8 cells (CFG below, fields from the first), because
# the partition step takes minutes at full size and the line does not depend
# on the sizes.

[gold]
read_verilog -lib dv/macros/fakeregfile_128x64.v dv/macros/fakeregfile_64x64.v dv/macros/fakeregfile_32x46.v
read_slang -D SYNTHESIS --keep-hierarchy -G CFG=320'h2000000040000000800000002000000080000009000000010000000020000001000000002 --top bqt_shp gold/common/bqt_pkg.sv gold/common/bqt_ram_1r1w.sv gold/shp/bqt_shp_bank.sv gold/shp/bqt_shp_port.sv gold/shp/bqt_shp.sv
blackbox bqt_shp_bank* bqt_shp_port*
prep -top bqt_shp

[gate]
read_verilog -lib dv/macros/fakeregfile_128x64.v dv/macros/fakeregfile_64x64.v dv/macros/fakeregfile_32x46.v
read_slang -D SYNTHESIS --keep-hierarchy -G CFG=320'h2000000040000000800000002000000080000009000000010000000020000001000000002 --top bqt_shp rtl/common/bqt_pkg.sv rtl/common/bqt_ram_1r1w.sv rtl/shp/bqt_shp_bank.sv rtl/shp/bqt_shp_port.sv rtl/shp/bqt_shp.sv
blackbox bqt_shp_bank* bqt_shp_port*
prep -top bqt_shp

[strategy sat]
use sat
depth 5
