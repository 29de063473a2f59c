`timescale 1ns / 1ps

module tb_pls_far_reject;
  import pls_pkg::*;

  // LIMITS
  localparam int unsigned WatchdogCycles = 40000;
  localparam int unsigned AnswerBound = 4;  // cycles from acceptance to response while ready is high

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT
  node_t node;

  pls_chan_if #(.T(fab_req_t)) far_req ();
  pls_chan_if #(.T(fab_rsp_t)) far_rsp ();

  pls_far_reject dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .node   (node),
      .far_req(far_req),
      .far_rsp(far_rsp)
  );

  // RUN STATE
  string test_name = "reject";
  int unsigned seed = 1;
  longint unsigned cycle = 0;
  bit failed = 1'b0;
  fab_req_t pending[$];  // accepted requests, oldest first
  int unsigned accepted_count = 0;
  int unsigned answered_count = 0;
  int unsigned stall_count = 0;
  int unsigned ready_run = 0;  // cycles with the response side ready and no response taken

  // Knobs
  int unsigned request_pct = 50;
  int unsigned ready_pct = 50;
  bit traffic_on = 1'b0;

  // Response seen while stalled, which must hold until it is taken
  bit held_valid = 1'b0;
  fab_rsp_t held_rsp;

  function automatic void fail(string reason);
    if (failed) return;
    failed = 1'b1;
    $display("RESULT FAIL: cycle %0d: %s", cycle, reason);
    $finish;
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic fab_req_t random_request();
    fab_req_t req;
    for (int unsigned i = 0; i < $bits(fab_req_t) / 32 + 1; i++) begin
      req = (req << 32) | fab_req_t'($urandom());
    end
    req.op = OpAtomic;
    return req;
  endfunction

  // DRIVERS
  // After reset a request holds its flit until it is accepted. Between
  // requests the flit carries other values, so a response built from an idle
  // cycle is seen. Requests also arrive in reset, when none may be accepted.
  always_ff @(posedge clk) begin
    if (!rst_n || !far_req.valid || far_req.ready) begin
      far_req.valid <= traffic_on && chance(request_pct);
      far_req.flit  <= random_request();
    end
    far_rsp.ready <= chance(ready_pct);
  end

  // CHECKS
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("cycle watchdog expired");

    if (!rst_n) begin
      pending.delete();
      held_valid <= 1'b0;
      if (far_req.ready) fail("request ready in reset");
    end else begin
      if (held_valid && (!far_rsp.valid || far_rsp.flit != held_rsp)) begin
        fail("a stalled response changed before it was taken");
      end
      held_valid <= far_rsp.valid && !far_rsp.ready;
      held_rsp   <= far_rsp.flit;

      if (far_rsp.valid && far_rsp.ready) begin
        fab_req_t oldest;
        if (pending.size() == 0) fail("response without a request");
        oldest = pending.pop_front();
        if (far_rsp.flit.dst != oldest.src) begin
          fail($sformatf("response dst %h, request src %h", far_rsp.flit.dst, oldest.src));
        end
        if (far_rsp.flit.src != node) begin
          fail($sformatf("response src %h, node %h", far_rsp.flit.src, node));
        end
        if (far_rsp.flit.tag != oldest.tag) begin
          fail($sformatf("response tag %h, request tag %h", far_rsp.flit.tag, oldest.tag));
        end
        if (far_rsp.flit.status != RspUnsupported) begin
          fail($sformatf("response status %s", far_rsp.flit.status.name()));
        end
        if (far_rsp.flit.result != '0) fail("response result not zero");
        answered_count <= answered_count + 1;
      end

      if (far_req.valid && far_req.ready) begin
        pending.push_back(far_req.flit);
        accepted_count <= accepted_count + 1;
      end
      if (far_req.valid && !far_req.ready) stall_count <= stall_count + 1;

      if (pending.size() == 0 || !far_rsp.ready || far_rsp.valid) begin
        ready_run <= 0;
      end else begin
        ready_run <= ready_run + 1;
        if (ready_run >= AnswerBound) fail("request not answered while the response side is ready");
      end
    end
  end

  // Knobs and reset change at the falling edge, away from the checks
  task automatic cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic drain();
    traffic_on = 1'b0;
    ready_pct  = 100;
    cycles(20);
    if (pending.size() != 0) fail($sformatf("%0d requests never answered", pending.size()));
    if (far_rsp.valid) fail("response valid with no request");
  endtask

  // MAIN
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    node = node_t'($urandom);

    traffic_on = 1'b1;
    cycles(5);
    rst_n = 1'b1;

    case (test_name)
      "reject": begin
        cycles(3000);
        request_pct = 100;
        ready_pct   = 100;
        cycles(1000);
        request_pct = 90;
        ready_pct   = 20;
        cycles(3000);
      end
      "reset": begin
        for (int unsigned i = 0; i < 20; i++) begin
          request_pct = 20 + $urandom % 81;
          ready_pct   = 10 + $urandom % 91;
          cycles(50 + $urandom % 300);
          rst_n = 1'b0;
          cycles(1 + $urandom % 4);
          rst_n = 1'b1;
        end
      end
      default: fail({"unknown test ", test_name});
    endcase

    drain();
    if (accepted_count < 100) fail($sformatf("only %0d requests accepted", accepted_count));
    if (stall_count == 0) fail("no request was stalled");
    $display("RESULT PASS: %0d cycles, %0d requests answered, %0d stalled request cycles", cycle,
             answered_count, stall_count);
    $finish;
  end

endmodule
