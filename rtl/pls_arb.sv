// Global lock arbiter that offers the oldest eligible request to the sequencer.
module pls_arb
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 4,
    parameter int unsigned SLOTS = NUM_SOCKETS * NumClusters,
    // With every tenant eligible a request waits at most 127 tenures, so an
    // 8-bit wait count saturates only for a request held back by throttling.
    parameter int unsigned WAIT_W = 8
) (
    input logic    clk,
    input logic    rst_n,
    input socket_t socket_id,
    input socket_t master_socket,

    pls_msg_rx_if.consumer msg_rx,  // LockReq, Init
    pls_chan_if.tx         msg_tx,  // msg_tx_t, Deny
    pls_grant_if.arb       grant,
    pls_budget_if.arb      budget
);

  // Slots of one socket sit together, so a slot index is {socket, local cluster}
  localparam int unsigned SlotsPerSocket = SLOTS / NUM_SOCKETS;
  localparam int unsigned LocalW = $clog2(SlotsPerSocket);
  localparam int unsigned SlotW = $clog2(SLOTS);
  localparam int unsigned BankSockets = 4;
  localparam int unsigned NumBanks = NUM_SOCKETS > BankSockets ? 2 : 1;
  localparam int unsigned BankSlots = SLOTS / NumBanks;
  localparam int unsigned BankSlotW = $clog2(BankSlots);
  localparam int unsigned UpperBank = NumBanks - 1;
  localparam bit HeadStage = NumBanks > 1;  // heads registered before the bank choice

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [SLOTS-1:0] slot_mask_t;
  typedef logic [BankSlotW-1:0] bank_slot_t;
  typedef logic [WAIT_W-1:0] wait_t;

  if (SlotsPerSocket < 2 || (1 << LocalW) != SlotsPerSocket ||
      SlotsPerSocket * NUM_SOCKETS != SLOTS || SlotsPerSocket > NumClusters ||
      NUM_SOCKETS > MaxSockets) begin : g_bad_size
    $error("pls_arb: SLOTS must be NUM_SOCKETS times a power of two from 2 to NumClusters");
  end

  if ((MaxSockets != 4 && MaxSockets != 8) ||
      (NumBanks > 1 && NUM_SOCKETS != NumBanks * BankSockets)) begin : g_bad_banks
    $error("pls_arb: PLS_MAX_SOCKETS must be 4 or 8, and NUM_SOCKETS at most 4 or exactly 8");
  end

  function automatic socket_t socket_of_slot(int unsigned slot);
    return socket_t'(slot >> LocalW);
  endfunction

  function automatic requester_t requester_of_slot(slot_t slot);
    requester_t requester;
    requester = '0;
    requester[RequesterW-1-:SocketW] = socket_of_slot(int'(slot));
    requester[LocalW-1:0] = slot[LocalW-1:0];
    return requester;
  endfunction

  // Position of a socket among same-cycle arrivals, 0 being the oldest
  function automatic socket_t rank_of(socket_t socket, socket_t first);
    if (socket >= first) begin
      return socket - first;
    end
    return socket_t'(NUM_SOCKETS) - first + socket;
  endfunction

  function automatic msg_tx_t deny_flit(slot_t slot, tenant_t tenant, socket_t src);
    msg_tx_t flit;
    flit = '0;
    flit.dst[socket_of_slot(int'(slot))] = 1'b1;
    flit.msg.mtype = MsgDeny;
    flit.msg.src = src;
    flit.msg.requester = requester_of_slot(slot);
    flit.msg.tenant = tenant;
    return flit;
  endfunction

  // STATE
  logic                         active;
  slot_mask_t                   queued_q;
  slot_mask_t                   deny_pending_q;
  socket_t                      priority_q;  // oldest position among same-cycle arrivals
  logic        [NumTenants-1:0] eligible_q;
  logic                         last_bank_q;  // bank of the last take, which loses a tie

  // Slot payload
  tenant_t     [     SLOTS-1:0] tenant_q;
  lock_class_e [     SLOTS-1:0] class_q;

  // Bank heads
  logic        [  NumBanks-1:0] head_valid;
  bank_slot_t  [  NumBanks-1:0] head_slot;
  tenant_t     [  NumBanks-1:0] head_tenant;
  lock_class_e [  NumBanks-1:0] head_class;
  wait_t       [  NumBanks-1:0] head_wait;

  // Offered pick
  logic                         pick_valid_q;
  slot_t                        pick_slot_q;
  tenant_t                      pick_tenant_q;
  lock_class_e                  pick_class_q;

  // Deny output
  logic                         tx_valid_q;
  msg_tx_t                      tx_flit_q;
  slot_t                        deny_next_q;  // round-robin start for the Deny scan

  assign active = socket_id == master_socket;

  // ARRIVALS
  logic    [MaxSockets-1:0] lock_req;
  logic    [MaxSockets-1:0] init_seen;
  logic    [MaxSockets-1:0] denied;
  logic    [MaxSockets-1:0] cleared_socket;
  socket_t                  priority_now;
  logic                     take;
  logic                     hold;

  always_comb begin
    for (int unsigned s = 0; s < MaxSockets; s++) begin
      lock_req[s] = active && s < NUM_SOCKETS && msg_rx.valid[s] &&
          msg_rx.msg[s].mtype == MsgLockReq;
      init_seen[s] = active && s < NUM_SOCKETS && msg_rx.valid[s] && msg_rx.msg[s].mtype == MsgInit;
      denied[s] = budget.deny[msg_rx.msg[s].tenant];
      cleared_socket[s] = init_seen[s] ||
          (active && grant.drop_valid && grant.drop_socket == socket_t'(s));
    end
  end

  // The pick is invalid in the cycle after a take. With registered heads a
  // drop or an Init also empties both stages, because a head chosen before a
  // slot left must not be compared against the other bank's newer head.
  assign take = active && grant.take && pick_valid_q;
  assign hold = take || (HeadStage && cleared_socket != '0);

  // Arrivals in the cycle of a take are already ordered by the rotated priority
  assign priority_now = !take ? priority_q :
      (priority_q == socket_t'(NUM_SOCKETS - 1)) ? '0 : priority_q + 1'b1;

  // SLOT UPDATE
  slot_mask_t             hit;
  slot_mask_t             queue_write;
  slot_mask_t             deny_write;
  slot_mask_t             slot_clear;
  slot_mask_t             take_slot;
  slot_mask_t             deny_sent;
  slot_mask_t             queued_d;
  slot_mask_t             deny_pending_d;
  socket_t    [SLOTS-1:0] rank_of_slot;
  logic                   tx_load;
  slot_t                  deny_slot;

  always_comb begin
    for (int unsigned i = 0; i < SLOTS; i++) begin
      automatic socket_t socket = socket_of_slot(i);
      hit[i] = lock_req[socket] && msg_rx.msg[socket].requester[LocalW-1:0] == LocalW'(i);
      queue_write[i] = hit[i] && !denied[socket];
      deny_write[i] = hit[i] && denied[socket];
      slot_clear[i] = cleared_socket[socket];
      take_slot[i] = take && pick_slot_q == slot_t'(i);
      deny_sent[i] = tx_load && deny_slot == slot_t'(i);
      rank_of_slot[i] = rank_of(socket, priority_now);
    end
    queued_d = (queued_q & ~slot_clear & ~take_slot) | queue_write;
    deny_pending_d = (deny_pending_q & ~slot_clear & ~deny_sent) | deny_write;
  end

  // BANKS
  // Bank 0 holds the slots of sockets 0 to 3 and bank 1 those of the rest.
  // A single bank drives its head straight into the pick register, so the
  // pick still takes one cycle from the registered slots.
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    pls_arb_bank #(
        .SLOTS     (BankSlots),
        .WAIT_W    (WAIT_W),
        .HEAD_STAGE(HeadStage)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .queued     (queued_q[b*BankSlots+:BankSlots]),
        .queue_write(queue_write[b*BankSlots+:BankSlots]),
        .clear      (slot_clear[b*BankSlots+:BankSlots]),
        .rank       (rank_of_slot[b*BankSlots+:BankSlots]),
        .tenant     (tenant_q[b*BankSlots+:BankSlots]),
        .lclass     (class_q[b*BankSlots+:BankSlots]),
        .eligible   (eligible_q),
        .take       (take),
        .hold       (hold),
        .head_valid (head_valid[b]),
        .head_slot  (head_slot[b]),
        .head_tenant(head_tenant[b]),
        .head_class (head_class[b]),
        .head_wait  (head_wait[b])
    );
  end

  // BANK CHOICE
  // The head that has waited more tenures wins, and a tie goes to the bank
  // that did not have the last take. Saturated heads tie.
  logic upper_wins;
  logic pick_valid_d;

  always_comb begin
    if (UpperBank == 0 || !head_valid[UpperBank]) begin
      upper_wins = 1'b0;
    end else if (!head_valid[0]) begin
      upper_wins = 1'b1;
    end else if (head_wait[UpperBank] != head_wait[0]) begin
      upper_wins = head_wait[UpperBank] > head_wait[0];
    end else begin
      upper_wins = !last_bank_q;
    end
  end

  assign pick_valid_d = active && head_valid != '0 && !hold;

  // DENY SCAN
  slot_mask_t deny_from_next;
  slot_mask_t deny_choice;

  always_comb begin
    for (int unsigned i = 0; i < SLOTS; i++) begin
      deny_from_next[i] = deny_pending_q[i] && slot_t'(i) >= deny_next_q;
    end
    deny_choice = (deny_from_next != '0) ? deny_from_next : deny_pending_q;
    deny_slot   = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (deny_choice[i]) begin
        deny_slot = slot_t'(i);
      end
    end
  end

  assign tx_load = (!tx_valid_q || msg_tx.ready) && deny_pending_q != '0;

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q       <= '0;
      deny_pending_q <= '0;
      priority_q     <= '0;
      last_bank_q    <= 1'b1;
      pick_valid_q   <= 1'b0;
      tx_valid_q     <= 1'b0;
      deny_next_q    <= '0;
    end else begin
      queued_q       <= queued_d;
      deny_pending_q <= deny_pending_d;
      priority_q     <= priority_now;
      pick_valid_q   <= pick_valid_d;
      if (take) begin
        last_bank_q <= pick_slot_q[SlotW-1];
      end
      if (tx_load) begin
        tx_valid_q  <= 1'b1;
        deny_next_q <= deny_slot + 1'b1;
      end else if (msg_tx.ready) begin
        tx_valid_q <= 1'b0;
      end
    end
  end

  // Payload
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (queue_write[i] || deny_write[i]) begin
        tenant_q[i] <= msg_rx.msg[socket_of_slot(i)].tenant;
        class_q[i]  <= msg_rx.msg[socket_of_slot(i)].lclass;
      end
    end
    eligible_q    <= budget.eligible;
    pick_slot_q   <= slot_t'({upper_wins, head_slot[upper_wins]});
    pick_tenant_q <= head_tenant[upper_wins];
    pick_class_q  <= head_class[upper_wins];
    if (tx_load) begin
      tx_flit_q <= deny_flit(deny_slot, tenant_q[deny_slot], socket_id);
    end
  end

  // OUTPUTS
  assign grant.pick_valid     = pick_valid_q;
  assign grant.pick_requester = requester_of_slot(pick_slot_q);
  assign grant.pick_tenant    = pick_tenant_q;
  assign grant.pick_class     = pick_class_q;

  assign msg_tx.valid         = tx_valid_q;
  assign msg_tx.flit          = tx_flit_q;

endmodule
