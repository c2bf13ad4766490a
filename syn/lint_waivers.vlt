`verilator_config
// Behavioral models of the ASAP7 memory macros keep the macro's own pin names and style.
lint_off -file "*/rtl/common/fakeram/*"
