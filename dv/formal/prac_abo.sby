# ABO window of tmc_prac, unbounded (PDR). Environment assumptions, all in prac_abo_wrap.sv:
# two ranks of two banks, both awake; tRCD 3, tRP 5, tRAS 6, tRC 11, tRTP 3, CWL 2, tWR 4,
# tRFM 12, tRFC 20 and a 100 CK window; the ACT limit (0 to 3) and the RFM count (1, 2 or 4)
# are free in every cycle, and the reference holds each Alert to the values of the cycle with
# its edge; Alert is free in every cycle; the manager sees the slots a cycle after they issue,
# and the issue stage model counts its own ACT of the previous cycle with the gate for one
# more ACT, grants the same request to the same rank at most once in three cycles, holds a
# maintenance command for a cycle after any command to its rank, closes a rank for a cycle
# after a maintenance command to it, issues only legal commands, and issues the maintenance
# request at its first legal phase unless a column command takes its rank in that cycle; a
# REFab stand-in may go to a closed rank unless an ABO-class request or the start cycle of a
# window or the cycle after it holds it back. Timing-safe mode, RAA and throttling are off.
# The strengthening invariants (the manager's window state equals the harness's copy of the
# previous cycle) are asserted and proved with the rest.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -f files.f --top prac_abo_wrap -D FORMAL -D LEMMAS
prep -top prac_abo_wrap

[files]
files.f
../../rtl/tmc_pkg.sv
../../rtl/tmc_prac_abo.sv
../../rtl/tmc_prac_cadence.sv
../../rtl/tmc_prac_raa.sv
../../rtl/tmc_prac_throttle.sv
../../rtl/tmc_prac.sv
prac_abo_wrap.sv
