// Bound assertions for the APB4 slave port of one copy.
module pls_apb_chk
  import pls_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [ApbAddrW-1:0] paddr,
    input logic [        31:0] pwdata,
    input logic [         3:0] pstrb,
    input logic [        31:0] prdata,
    input logic                pready,
    input logic                pslverr
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic setup;
  logic access;
  logic done;

  assign setup  = psel && !penable;
  assign access = psel && penable;
  assign done   = access && pready;

  // MASTER SIDE
  a_enable_needs_select :
  assert property (penable |-> psel);

  a_setup_then_access :
  assert property (setup |=> access);

  a_access_after_setup :
  assert property (access && !$past(access && !pready) |-> $past(setup));

  a_stable_through_access :
  assert property (setup || (access && !pready) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_enable_drops_after_transfer :
  assert property (done |=> !penable);

  a_no_unknown_control :
  assert property (!$isunknown(psel) && !$isunknown(penable));

  a_read_strobes_low :
  assert property (psel && !pwrite |-> pstrb == 4'h0);

  a_no_unknown_request :
  assert property (psel |-> !$isunknown({paddr, pwrite, pwdata, pstrb}));

  // SLAVE SIDE
  a_one_wait_state :
  assert property (access && !pready |=> pready);

  a_error_with_ready :
  assert property (pslverr |-> done);

  a_no_unknown_answer :
  assert property (access |-> !$isunknown({pready, pslverr}));

  a_read_data_known :
  assert property (done && !pwrite |-> !$isunknown(prdata));

  // A copy in reset takes no transfer, so an access that spans the reset gets no answer.
  a_no_answer_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && psel && penable |-> !pready);

  c_wait_state :
  cover property (access && !pready);

  c_error :
  cover property (pslverr);

  c_back_to_back :
  cover property (done ##1 setup);

endmodule

bind pls_top pls_apb_chk u_apb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel_i),
    .penable(penable_i),
    .pwrite (pwrite_i),
    .paddr  (paddr_i),
    .pwdata (pwdata_i),
    .pstrb  (pstrb_i),
    .prdata (prdata_o),
    .pready (pready_o),
    .pslverr(pslverr_o)
);
