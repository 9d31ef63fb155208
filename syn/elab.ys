# =============================================================================
# elab.ys : whole-design elaboration checks in Yosys
# =============================================================================

read_slang -D SYNTHESIS --keep-hierarchy -f rtl/rfl_rdc.f -f dv/models/models.f --top rfl_rdc
hierarchy -top rfl_rdc
blackbox fakeram7_2048x39* fakeregfile_*
proc

# The clock-gate wrapper holds the only intended latch
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u rfl_clock_gate* %d

flatten
opt_clean
check -assert
