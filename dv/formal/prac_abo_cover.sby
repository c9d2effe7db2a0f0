# Reachability of the ABO proof's cases in its own harness: a window opened inside tRFC of a
# REFab and served, an Alert inside an RFM sequence and the reloaded sequence served, three
# ACTs at limit 3, a first RFMab at limit 0, and PRAC_CTRL written inside a window (an ACT
# with the field below the window's count, a window opened at limit 0 served with the field
# at 3, a second Alert whose limit the kept count already reaches). Bounded cover, depth 30.
[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
read_slang -f files.f --top prac_abo_wrap -D FORMAL -D COVER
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
