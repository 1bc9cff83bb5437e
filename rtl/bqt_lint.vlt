`verilator_config
// Assertions name the reset in disable iff, which the linter counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET

// The package holds the whole register map and every field width, and each
// unit uses only its own part.
lint_off -rule UNUSEDPARAM -file "*/bqt_pkg.sv"

// The configuration helpers read only the fields they combine.
lint_off -rule UNUSEDSIGNAL -file "*/bqt_pkg.sv"

// Struct fields named queue clash only with a C++ word, which the generated
// model renames.
lint_off -rule SYMRSVDWORD
