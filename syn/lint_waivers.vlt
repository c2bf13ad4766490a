`verilator_config
// Behavioral models of the ASAP7 memory macros keep the macro's own pin names and style.
lint_off -file "*rtl/common/fakeram/*"
// The shared packages serve every unit and build, so a build need not use every constant.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
// Unused outputs of library instances are left open on purpose, connected by name with no signal.
lint_off -rule PINCONNECTEMPTY
// Assertions disable on the asynchronous reset, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET
// Every unit reads only its own fields of the shared configuration and work-item header.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'config_i'*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'*header*'*"
