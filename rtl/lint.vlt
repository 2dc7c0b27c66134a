`verilator_config
// The packages hold constants for every unit, so a build of one unit or of a
// reduced configuration leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
