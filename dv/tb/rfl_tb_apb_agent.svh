// =============================================================================
// rfl_tb_apb_agent.svh : APB4 requester with checked accesses
// =============================================================================

class rfl_tb_apb_agent;
  virtual rfl_tb_apb_if vif;
  rfl_tb_rng            rng;
  int                   accesses;

  function new(virtual rfl_tb_apb_if vif, rfl_tb_rng rng);
    this.vif      = vif;
    this.rng      = rng;
    this.accesses = 0;
  endfunction

  task idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endtask

  // One access. With now set, the setup phase is driven at once so that the
  // next pclk edge already samples it.
  task access (input bit write, input bit [11:0] addr, input bit [31:0] wdata, input bit [3:0] strb,
               output bit [31:0] rdata, output bit err, input bit now = 0);
    if (!now) @(posedge vif.pclk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? wdata : 32'(rng.next64());
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= 3'(rng.below(8));
    @(posedge vif.pclk);
    vif.penable <= 1'b1;
    @(negedge vif.pclk);
    rdata = vif.prdata;
    err   = vif.pslverr;
    rfl_tb_log::check(vif.pready === 1'b1, $sformatf("APB pready not 1 at 0x%03h", addr));
    @(posedge vif.pclk);
    idle();
    accesses++;
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit exp_err = 0, bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit        err;
    access (1, addr, data, strb, rdata, err);
    rfl_tb_log::check(
        err == exp_err, $sformatf(
        "APB write 0x%03h = 0x%08h: pslverr %0b, expected %0b", addr, data, err, exp_err));
  endtask

  task read(input bit [11:0] addr, output bit [31:0] data, input bit exp_err = 0);
    bit err;
    access (0, addr, 32'h0, 4'h0, data, err);
    rfl_tb_log::check(err == exp_err, $sformatf(
                      "APB read 0x%03h: pslverr %0b, expected %0b", addr, err, exp_err));
  endtask

  task expect_read(bit [11:0] addr, bit [31:0] value, bit [31:0] mask = 32'hFFFFFFFF,
                   string what = "");
    bit [31:0] data;
    read(addr, data);
    rfl_tb_log::check(
        (data & mask) == (value & mask), $sformatf(
        "APB read 0x%03h %s: 0x%08h, expected 0x%08h (mask 0x%08h)", addr, what, data, value, mask
        ));
  endtask

  // Write then read back through the field mask
  task write_check(bit [11:0] addr, bit [31:0] data, int unsigned taps);
    bit [31:0] mask;
    mask = rfl_tb_regmap::read_mask(addr, taps);
    write(addr, data);
    expect_read(addr, data & mask, 32'hFFFFFFFF, "read back");
  endtask
endclass
