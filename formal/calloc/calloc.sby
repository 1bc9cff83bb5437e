[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D BQT_FORMAL --top calloc_formal bqt_pkg.sv bqt_ram_1r1w.sv bqt_calloc.sv calloc_formal.sv
prep -top calloc_formal
memory_map
opt -fast

[files]
../../rtl/common/bqt_pkg.sv
../../rtl/common/bqt_ram_1r1w.sv
../../rtl/calloc/bqt_calloc.sv
calloc_formal.sv
