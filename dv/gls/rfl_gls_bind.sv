// =============================================================================
// rfl_gls_bind.sv : FIR output check on the netlist equalizer
// =============================================================================

// The netlist keeps the equalizer as its own module with the RTL port names,
// so the FIR check binds to it through its ports. The netlist is the default
// build (8 lanes, 12 taps).
bind \rfl_equalizer$rfl_rdc.u_equalizer rfl_gls_fir_check #(
    .Lanes(8),
    .Taps (12)
) u_fir_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .data_i (data_i),
    .trim_o (trim_o),
    .valid_o(valid_o),
    .y_o    (y_o),
    .taps_o (taps_o)
);
