// Drives rst_n synchronously to clk
class afl_reset_driver;

  virtual afl_sys_vif vif;
  int unsigned resets_applied = 0;
  event released;

  function new(virtual afl_sys_vif vif);
    this.vif = vif;
  endfunction

  // Holds rst_n low for exactly `cycles` rising edges and returns in the time
  // step of the release, so a caller can start an access in the first cycle
  // out of reset.
  task apply(int unsigned cycles = 16);
    if (cycles < 16) begin
      afl_log::warning("reset", $sformatf("%0d reset cycles requested, using the minimum of 16", cycles));
      cycles = 16;
    end
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    resets_applied++;
    repeat (cycles) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    -> released;
    afl_log::debug("reset", $sformatf("released after %0d cycles", cycles));
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge vif.clk);
  endtask

  function bit in_reset();
    return vif.rst_n !== 1'b1;
  endfunction

endclass
