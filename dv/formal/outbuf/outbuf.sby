# =============================================================================
# outbuf.sby : output-buffer proofs at P = 4, 16-bit sectors, two entries
# =============================================================================
#
# local     unbounded (abc pdr): AXI4-Stream rules, refusal and overflow pulse
#           and sector statistics
# fifo      unbounded (k-induction, 6 steps): the beat FIFO keeps every
#           stored beat, in order and with its data, and offers it in time
# sectors   bounded, depth 15: every property with the beat and sector trackers
# ends      bounded, depth 15: every property with the read-end tracker and
#           the port progress, and the design's own assertions
# reach     cover, depth 14: every tracked case is reachable
#
# read_slang defines SYNTHESIS unless told otherwise, which leaves out the
# design's assertions. The ends task turns that off to prove them.

[tasks]
local
fifo
sectors trackers
ends trackers
reach

[options]
local: mode prove
fifo: mode prove
fifo: depth 6
trackers: mode bmc
trackers: depth 15
reach: mode cover
reach: depth 14
timeout 300

[engines]
local: abc pdr
fifo: smtbmc bitwuzla
trackers: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
local: read_slang -D FORMAL -G Trackers=0 rfl_pkg.sv rfl_sp_ram_formal.sv rfl_ob_data.sv rfl_outbuf.sv rfl_ob_formal.sv --top rfl_ob_formal
fifo: read_slang -D FORMAL rfl_pkg.sv rfl_sp_ram_formal.sv rfl_ob_data.sv rfl_ob_data_formal.sv --top rfl_ob_data_formal
sectors: read_slang -D FORMAL -G Trackers=3 rfl_pkg.sv rfl_sp_ram_formal.sv rfl_ob_data.sv rfl_outbuf.sv rfl_ob_formal.sv --top rfl_ob_formal
ends: read_slang --no-synthesis-define -D FORMAL -G Trackers=12 rfl_pkg.sv rfl_sp_ram_formal.sv rfl_ob_data.sv rfl_outbuf.sv rfl_ob_formal.sv --top rfl_ob_formal
reach: read_slang -D FORMAL rfl_pkg.sv rfl_sp_ram_formal.sv rfl_ob_data.sv rfl_outbuf.sv rfl_ob_formal.sv --top rfl_ob_formal
fifo: prep -top rfl_ob_data_formal
~fifo: prep -top rfl_ob_formal

[files]
../../../rtl/rfl_pkg.sv
../../../rtl/rfl_ob_data.sv
../../../rtl/rfl_outbuf.sv
rfl_sp_ram_formal.sv
rfl_ob_formal.sv
rfl_ob_data_formal.sv

