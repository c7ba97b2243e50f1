// APB4 rules for the register port, both directions
`timescale 1ps/1ps
module afl_apb_protocol_chk #(
  parameter int unsigned ADDR_WIDTH = 12
) (
  input logic clk,
  input logic rst_n,
  input logic [ADDR_WIDTH-1:0] paddr,
  input logic psel,
  input logic penable,
  input logic pwrite,
  input logic [31:0] pwdata,
  input logic [3:0] pstrb,
  input logic [2:0] pprot,
  input logic [31:0] prdata,
  input logic pready,
  input logic pslverr
);

  // Reset state
  wire in_reset = !rst_n;

  // Subordinate side
  a_pready_low_in_reset: assert property (@(posedge clk) in_reset |-> !pready)
    else $error("pready high in reset");
  a_pready_known: assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(pready))
    else $error("pready unknown in an access phase");
  a_response_known: assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready |-> !$isunknown(pslverr) && (pwrite || !$isunknown(prdata)))
    else $error("pslverr or prdata unknown at the end of a transfer");

  // Manager side
  a_penable_needs_psel: assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
    else $error("penable without psel");
  a_setup_then_access: assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable |=> psel && penable)
    else $error("setup phase not followed by an access phase");
  a_setup_stable: assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable |=> $stable({paddr, pwrite, pwdata, pstrb, pprot}))
    else $error("APB address or data changed entering the access phase");
  a_access_stable: assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable({paddr, pwrite, pwdata, pstrb, pprot}))
    else $error("APB access phase changed before pready");
  a_access_ends: assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable)
    else $error("penable held after pready");
  a_read_no_strobe: assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'h0)
    else $error("pstrb set on a read");

endmodule
