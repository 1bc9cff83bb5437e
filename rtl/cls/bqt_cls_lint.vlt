`verilator_config
// The package holds every width and the whole register map, and each unit
// uses only its own part.
lint_off -rule UNUSEDPARAM -file "*/bqt_cls_pkg.sv"

// The configuration helpers read only the fields they combine.
lint_off -rule UNUSEDSIGNAL -file "*/bqt_cls_pkg.sv"
