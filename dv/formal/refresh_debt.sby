# Refresh debt of tmc_refresh, unbounded (k-induction at depth 48, which is also the depth of
# the base case). Environment rules, all in refresh_debt_env.sv: one or two ranks, 16 or 32
# banks, any postpone_max and pullin_max of the field and tREFI 320 CK or more, chosen at
# reset; the temperature flag is free in every cycle; the engine sees the slots and the power
# state a cycle late; the issue stage grants the same request to the same rank at most once in
# three cycles, takes a request only to an awake rank, and takes a request or a power change
# only if its rank had no command in the previous cycle; a request offered unchanged is issued
# by its second cycle unless a due PDX takes the slot or it may not be taken; ABO-class PRAC
# requests last at most two cycles with three free cycles after each burst, and PRAC requests
# of lower classes are free; a rank stays at least four cycles in a power state, enters
# power-down only when the sequencer's power unit (tmc_init_seq_power, fed with the debt and
# wake flags as in the subchannel) shows a PDE request for it in the registered request of that
# cycle, and gets PDX within two cycles of asking to wake;
# REFab from other units may come to an awake rank that had no command in the previous cycle,
# unless its debt is at the pull-in limit. The DRAM reset input is held low, because a reset
# only returns the engine to the state it has with refresh disabled. The strengthening
# invariants (urgent REF within 18 cycles, tREFI phase since the limit, bounds of the
# environment's own counters) are asserted and proved with the rest.
[options]
mode prove
depth 48

[engines]
smtbmc yices

[script]
# The power unit is read first with SYNTHESIS defined, which leaves out its assertions: they
# use implications, which this front end does not take.
read_slang tmc_pkg.sv tmc_init_seq_power.sv --top tmc_init_seq_power
read_slang --no-synthesis-define tmc_pkg.sv tmc_maint_arb.sv tmc_refresh.sv refresh_debt_env.sv --top refresh_debt_env
prep -top refresh_debt_env

[files]
../../rtl/tmc_pkg.sv
../../rtl/tmc_maint_arb.sv
../../rtl/tmc_refresh.sv
../../rtl/tmc_init_seq_power.sv
refresh_debt_env.sv
