`verilator_config
// Waivers, one per line, each with its reason.

// The shared localparam headers are included whole by every unit, and each unit uses a few names.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'PDC_*"

// cfg and tim are flat buses of every configuration field, and each unit reads only its own.
lint_off -rule UNUSEDSIGNAL -file "*rtl/*" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/*" -match "*'tim'*"

// Bound checkers use "disable iff (!rst_n)", which Verilator counts as a synchronous use of the
// asynchronous reset of the module they are bound into.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
// The same for reset nets that Verilator names after the reset synchronizer's last flop.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_s2*"
lint_off -rule SYNCASYNCNET -file "*" -match "*presetn*"
// The same for the APB crossing's control reset, which Verilator reports by its own name once
// the data-flow optimizer is off.
lint_off -rule SYNCASYNCNET -file "*" -match "*ctrl_rst_p_n*"

// The per-cycle drop count of the scheduler's issue stage is read by the testbenches by its
// hierarchical name and by nothing in the design.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pdc_sched.v" -match "*'iss_drop_count'*"
