`timescale 1ns / 1ps

module tb_pls_csr;
  import pls_pkg::*;

  `include "tb_regs.svh"

  // LIMITS
  localparam int unsigned WaitLimit = 8;  // access-phase cycles before a transfer counts as lost
  localparam int unsigned CountSettle = 16;  // last event to the first read of its counter
  localparam int unsigned MaxReplays = 9;  // per socket

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT
  logic                               psel = 1'b0;
  logic                               penable = 1'b0;
  logic                               pwrite = 1'b0;
  logic           [     ApbAddrW-1:0] paddr = '0;
  logic           [             31:0] pwdata = '0;
  logic           [              3:0] pstrb = '0;
  logic           [             31:0] prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               irq;
  timer_cfg_t                         timers;
  tenant_policy_t [   NumTenants-1:0] policy;
  logic           [NumHomeSlices-1:0] far_rsp_taken;
  rsp_status_e    [NumHomeSlices-1:0] far_rsp_status;

  pls_regcfg_if regcfg ();
  pls_event_if events ();
  pls_budget_if budget ();
  pls_linkstat_if linkstat ();

  pls_csr dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .timers        (timers),
      .policy        (policy),
      .regcfg        (regcfg),
      .events        (events),
      .budget        (budget),
      .linkstat      (linkstat),
      .far_rsp_taken (far_rsp_taken),
      .far_rsp_status(far_rsp_status),
      .irq           (irq)
  );

  // QUIET INPUTS
  // Only the replay report moves. Everything else the register file counts stays idle.
  assign regcfg.view_cfg = '0;
  assign regcfg.view_level = '0;
  assign budget.grant_valid = 1'b0;
  assign budget.grant_tenant = '0;
  assign budget.tenure_valid = 1'b0;
  assign budget.tenure_tenant = '0;
  assign budget.tenure_cycles = '0;
  assign events.trap_valid = 1'b0;
  assign events.trap_tenant = '0;
  assign events.count_valid = 1'b0;
  assign events.count_tenant = '0;
  assign events.deny_valid = 1'b0;
  assign events.deny_tenant = '0;
  assign events.intake_stale = 1'b0;
  assign events.rmw_stray = '0;
  assign events.seq_stale = '0;
  assign events.seq_unexpected = '0;
  assign events.local_stale = 1'b0;
  assign events.local_unexpected = 1'b0;
  assign events.abort_valid = 1'b0;
  assign events.abort_cause = CauseNone;
  assign events.error_valid = 1'b0;
  assign events.error_entry = '0;
  assign events.error_more = '0;
  assign events.error_fill = 1'b0;
  assign events.error_abort = 1'b0;
  assign linkstat.replay_type = MsgStopAck;
  assign linkstat.replay_epoch = '0;
  assign linkstat.round_valid = '0;
  assign linkstat.round_type = '0;
  assign linkstat.round_epoch = '0;
  assign linkstat.link_up = '1;
  assign linkstat.link_down = '0;
  assign linkstat.send_room = '0;
  assign linkstat.send_credits = '0;
  assign far_rsp_taken = '0;
  assign far_rsp_status = '0;

  logic    replay_valid = 1'b0;
  socket_t replay_socket = '0;
  assign linkstat.replay_valid  = replay_valid;
  assign linkstat.replay_socket = replay_socket;

  // RUN STATE
  string test_name = "replay_links";
  int unsigned seed = 1;
  longint cycle = 0;
  bit failed = 1'b0;
  int unsigned replays[MaxSockets];

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string reason);
    if (failed) return;
    failed = 1'b1;
    $display("RESULT FAIL: cycle %0d: %s", cycle, reason);
    $finish;
  endfunction

  function automatic int find(string name);
    for (int i = 0; i < TbNumRegs; i++) if (TbRegName[i] == name) return i;
    return -1;
  endfunction

  // Entries of a counter block in the register table
  function automatic int unsigned entries(string name);
    int unsigned count;
    count = 0;
    while (find($sformatf("%s[%0d]", name, count)) >= 0) count++;
    return count;
  endfunction

  task automatic cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // APB READ
  // Inputs change at the falling edge, so the register file samples them at the
  // next rising edge.
  task automatic read(string name, output logic [31:0] data);
    int unsigned waited;
    int index;
    index = find(name);
    if (index < 0) begin
      fail({name, " is not in the register table"});
      return;
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = ApbAddrW'(TbRegOffset[index]);
    pstrb = 4'h0;
    cycles(1);
    penable = 1'b1;
    cycles(1);
    waited = 1;
    while (!pready && waited < WaitLimit) begin
      cycles(1);
      waited++;
    end
    if (!pready) fail($sformatf("read of %s not answered in %0d cycles", name, WaitLimit));
    if (pslverr) fail($sformatf("read of %s got PSLVERR", name));
    data = prdata;
    cycles(1);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // REPLAY REPORTS
  // A different number of one-cycle reports on the link to every socket, in a
  // random order and with random gaps
  task automatic report_replays();
    socket_t order[$];
    for (int s = 0; s < MaxSockets; s++) begin
      replays[s] = 1 + (s + seed) % MaxReplays;
      for (int i = 0; i < replays[s]; i++) order.push_back(socket_t'(s));
    end
    order.shuffle();
    foreach (order[i]) begin
      replay_valid  = 1'b1;
      replay_socket = order[i];
      cycles(1);
      replay_valid = 1'b0;
      cycles($urandom_range(3));
    end
    cycles(CountSettle);
  endtask

  // Entry n counts the link to socket n. Links to sockets beyond the table's
  // entries have no counter, and no link went down.
  task automatic check_link_counters();
    logic [31:0] data;
    int unsigned replay_entries;
    int unsigned down_entries;
    replay_entries = entries("REPLAY_COUNT");
    down_entries   = entries("LINK_DOWN_COUNT");
    if (replay_entries == 0 || down_entries == 0) fail("no link counters in the register table");
    for (int n = 0; n < replay_entries; n++) begin
      read($sformatf("REPLAY_COUNT[%0d]", n), data);
      $display("REPLAY_COUNT[%0d] reads %0d after %0d reports", n, data, replays[n]);
      if (data !== 32'(replays[n]))
        fail($sformatf("REPLAY_COUNT[%0d] reads %0d, expected %0d", n, data, replays[n]));
    end
    for (int n = 0; n < down_entries; n++) begin
      read($sformatf("LINK_DOWN_COUNT[%0d]", n), data);
      if (data !== '0) fail($sformatf("LINK_DOWN_COUNT[%0d] reads %0d with no link down", n, data));
    end
    read("STALE_INTAKE", data);
    if (data !== '0) fail($sformatf("STALE_INTAKE reads %0d with no event", data));
  endtask

  // MAIN
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycles(5);
    rst_n = 1'b1;
    cycles(5);

    case (test_name)
      "replay_links": begin
        report_replays();
        check_link_counters();
      end
      default: fail({"unknown test ", test_name});
    endcase

    cycles(10);
    $display("RESULT PASS: %0d cycles, replay reports on %0d links", cycle, MaxSockets);
    $finish;
  end

  initial begin
    #100000;
    fail("watchdog");
  end

endmodule
