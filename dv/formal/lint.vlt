`verilator_config

// The harnesses have no reset pin. Their reset counter starts from its declared value, which
// is also the solver's initial state.
lint_off -rule PROCASSINIT -file "*dv/formal/prac_abo_wrap.sv" -match "*'reset_count'"
lint_off -rule PROCASSINIT -file "*dv/formal/refresh_debt_env.sv" -match "*'started_r'"

// Every output of tmc_prac is connected. The ABO proof reads the gate, the request and the
// window outputs only, with RAA and throttling off.
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/prac_abo_wrap.sv" -match "*'gate'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/prac_abo_wrap.sv" -match "*'wake'"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/prac_abo_wrap.sv" -match "*'alert_count'"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/prac_abo_wrap.sv" -match "*'alert_event'"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/prac_abo_wrap.sv" -match "*'throttled'"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/prac_abo_wrap.sv" -match "*'throttle_on'"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/prac_abo_wrap.sv" -match "*'raa_rfm'"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/prac_abo_wrap.sv" -match "*'ts_window'"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/prac_abo_wrap.sv" -match "*'srx_allowed'"

// The ACT block, the pull-in floor and the REFsb fallback of tmc_refresh play no part in the
// debt, and the environment keeps the whole granted request but compares only its command and
// rank.
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/refresh_debt_env.sv" -match "*'act_block'"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/refresh_debt_env.sv" -match "*'floor'"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/refresh_debt_env.sv" -match "*'refsb_fallback'"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/refresh_debt_env.sv" -match "*'grant_r'*"

// The package serves the whole design, and a harness around one unit uses part of it. The
// lint of tmc_top still checks every package parameter.
lint_off -rule UNUSEDPARAM -file "*rtl/tmc_pkg.sv"

// The refresh environment takes only the power-down requests of the power unit and keeps its
// own power state, which tracks the slots a cycle earlier.
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/refresh_debt_env.sv" -match "*'seq_pwr'"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/refresh_debt_env.sv" -match "*'seq_req_r'*"
