`verilator_config
// Assertions name the reset in disable iff, which the linter counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET

// The packages hold every field width and the whole register map, and each
// unit uses only its own part.
lint_off -rule UNUSEDPARAM -file "*/bqt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/bqt_cls_pkg.sv"

// The configuration helpers read only the fields they combine.
lint_off -rule UNUSEDSIGNAL -file "*/bqt_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/bqt_cls_pkg.sv"

// Struct fields of the shared package named queue clash only with a C++
// word, which the generated model renames.
lint_off -rule SYMRSVDWORD -file "*/bqt_pkg.sv"
