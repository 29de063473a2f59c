// Bound checks for the register file, with expected values from the register description.
module pls_csr_chk
  import pls_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [ApbAddrW-1:0] paddr,
    input logic [        31:0] pwdata,
    input logic [         3:0] pstrb,
    input logic [        31:0] prdata,
    input logic                pready,
    input logic                pslverr,

    input timer_cfg_t                      timers,
    input tenant_policy_t [NumTenants-1:0] policy,
    input logic                            irq,

    input logic                             error_valid,
    input logic         [              1:0] rmw_stray,
    input logic                             intake_stale,
    input logic         [              2:0] seq_stale,
    input logic                             local_stale,
    input logic                             abort_valid,
    input abort_cause_e                     abort_cause,
    input logic                             replay_valid,
    input socket_t                          replay_socket,
    input logic         [NumHomeSlices-1:0] far_rsp_taken
);

  `include "tb_regs.svh"

  localparam int unsigned AccessRw = 0;
  localparam int unsigned AccessRo = 1;
  localparam int unsigned AccessW1c = 2;
  localparam int unsigned FlagWindow = 1;
  localparam int unsigned FlagVolatile = 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic int find(logic [ApbAddrW-1:0] addr);
    for (int i = 0; i < TbNumRegs; i++) begin
      if (addr[1:0] == 2'b00 && TbRegOffset[i] == int'(addr)) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int find_name(string name);
    for (int i = 0; i < TbNumRegs; i++) begin
      if (TbRegName[i] == name) begin
        return i;
      end
    end
    return -1;
  endfunction

  // APB HANDSHAKE
  logic first_access;
  logic [31:0] byte_mask;
  int index;

  assign first_access = psel && penable && !pready;
  assign index = find(paddr);

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end

  a_ready_not_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !pready);

  a_one_wait_state :
  assert property (psel && penable && !$past(psel && penable) |-> !pready ##1 pready);

  a_error_only_when_ready :
  assert property (pslverr |-> pready);

  // SHADOW OF THE WRITABLE REGISTERS
  // Decode, access and writable bits come from the description only.
  logic [31:0] shadow_q[TbNumRegs];
  logic [31:0] expect_q;
  logic expect_error_q;
  logic expect_check_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < TbNumRegs; i++) begin
        shadow_q[i] <= TbRegReset[i];
      end
      expect_error_q <= 1'b0;
      expect_check_q <= 1'b0;
      expect_q <= '0;
    end else if (first_access) begin
      expect_error_q <= index < 0 || (pwrite && TbRegAccess[index] == AccessRo);
      expect_check_q <= !pwrite && index >= 0 && TbRegAccess[index] == AccessRw &&
          (TbRegFlags[index] & FlagWindow) == 0;
      expect_q <= index >= 0 ? shadow_q[index] : '0;
      if (pwrite && index >= 0 && TbRegAccess[index] == AccessRw) begin
        shadow_q[index] <= ((shadow_q[index] & ~byte_mask) | (pwdata & byte_mask)) &
            TbRegWritable[index];
      end
    end
  end

  a_error_decode :
  assert property (pready |-> pslverr == expect_error_q)
  else
    $error(
        "pls_csr: pslverr %0b at %h, description says %0b", pslverr, $past(paddr), expect_error_q
    );

  a_read_error_zero :
  assert property (pready && pslverr && !pwrite |-> prdata == '0);

  a_read_writable :
  assert property (pready && expect_check_q |-> prdata == expect_q)
  else $error("pls_csr: read %h at %h, last written %h", prdata, paddr, expect_q);

  // SETTINGS OUTPUTS
  int policy_base;
  int timer_link;
  int timer_hold;
  int timer_settle;

  initial begin
    policy_base  = find_name("POLICY[0]");
    timer_link   = find_name("TIMER_LINK");
    timer_hold   = find_name("TIMER_HOLD");
    timer_settle = find_name("TIMER_SETTLE");
  end

  for (genvar t = 0; t < NumTenants; t++) begin : g_policy
    a_policy_out :
    assert property (policy[t] == tenant_policy_t'(shadow_q[policy_base+t][5:0]));
  end

  a_timers_out :
  assert property (timers.link_timeout == timer_t'(shadow_q[timer_link]) &&
      timers.hold_timeout == timer_t'(shadow_q[timer_hold]) &&
      timers.settle_time == timer_t'(shadow_q[timer_settle]));

  // EVENT COUNT MODEL
  // Counts kept from the event pulses, compared with every read of the
  // counter, as sampled in the first access cycle.
  int stray_at;
  int stale_intake_at;
  int stale_seq_at;
  int stale_local_at;
  int abort_at;
  int replay_at;
  int replay_entries;
  int far_slice_at;
  int irq_status_at;
  int irq_enable_at;

  initial begin
    stray_at        = find_name("STRAY_COMPLETIONS");
    stale_intake_at = find_name("STALE_INTAKE");
    stale_seq_at    = find_name("STALE_SEQ");
    stale_local_at  = find_name("STALE_LOCAL");
    abort_at        = find_name("ABORT_STOP_TIMEOUT");
    replay_at       = find_name("REPLAY_COUNT[0]");
    far_slice_at    = find_name("FAR_SLICE_COUNT[0]");
    irq_status_at   = find_name("IRQ_STATUS");
    irq_enable_at   = find_name("IRQ_ENABLE");

    replay_entries  = 0;
    while (find_name($sformatf("REPLAY_COUNT[%0d]", replay_entries)) >= 0) replay_entries++;
  end

  logic [31:0] count_q                                                        [TbNumRegs];
  logic [31:0] count_expect_q;
  logic        count_check_q;
  logic        error_seen_q;  // ERROR interrupt bit as software should see it

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < TbNumRegs; i++) begin
        count_q[i] <= '0;
      end
      count_check_q  <= 1'b0;
      count_expect_q <= '0;
      error_seen_q   <= 1'b0;
    end else begin
      count_q[stray_at] <= count_q[stray_at] + 32'(rmw_stray[0]) + 32'(rmw_stray[1]);
      count_q[stale_intake_at] <= count_q[stale_intake_at] + 32'(intake_stale);
      count_q[stale_seq_at] <= count_q[stale_seq_at] + 32'(seq_stale);
      count_q[stale_local_at] <= count_q[stale_local_at] + 32'(local_stale);
      for (int c = 1; c <= 5; c++) begin
        if (abort_valid && int'(abort_cause) == c) begin
          count_q[abort_at+c-1] <= count_q[abort_at+c-1] + 1;
        end
      end
      // With eight sockets the links to sockets 4 to 7 have no entry, so their
      // replays must not spill into the LINK_DOWN_COUNT entries that follow.
      for (int s = 0; s < MaxSockets; s++) begin
        if (replay_valid && int'(replay_socket) == s && s < replay_entries) begin
          count_q[replay_at+s] <= count_q[replay_at+s] + 1;
        end
      end
      for (int h = 0; h < NumHomeSlices; h++) begin
        count_q[far_slice_at+h] <= count_q[far_slice_at+h] + 32'(far_rsp_taken[h]);
      end

      if (error_valid) begin
        error_seen_q <= 1'b1;
      end else if (first_access && pwrite && index == irq_status_at && pstrb[0] && pwdata[0]) begin
        error_seen_q <= 1'b0;
      end

      count_check_q <= 1'b0;
      if (first_access && !pwrite && index >= 0) begin
        count_expect_q <= count_q[index];
        count_check_q <= index == stray_at || index == stale_intake_at || index == stale_seq_at ||
            index == stale_local_at || (index >= abort_at && index < abort_at + 5) ||
            (index >= replay_at && index < replay_at + replay_entries) ||
            (index >= far_slice_at && index < far_slice_at + NumHomeSlices);
      end
    end
  end

  a_counter_read :
  assert property (pready && count_check_q |-> prdata == count_expect_q)
  else $error("pls_csr: counter at %h reads %0d, model %0d", paddr, prdata, count_expect_q);

  // The ERROR interrupt follows its status bit and its enable
  a_irq_error :
  assert property (shadow_q[irq_enable_at][0] && error_seen_q |-> irq);

  c_error_logged :
  cover property (error_valid);

  c_counter_read :
  cover property (pready && count_check_q && count_expect_q != 0);

endmodule

bind pls_csr pls_csr_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .timers       (timers),
    .policy       (policy),
    .irq          (irq),
    .error_valid  (events.error_valid),
    .rmw_stray    (events.rmw_stray),
    .intake_stale (events.intake_stale),
    .seq_stale    (events.seq_stale),
    .local_stale  (events.local_stale),
    .abort_valid  (events.abort_valid),
    .abort_cause  (events.abort_cause),
    .replay_valid (linkstat.replay_valid),
    .replay_socket(linkstat.replay_socket),
    .far_rsp_taken(far_rsp_taken)
);
