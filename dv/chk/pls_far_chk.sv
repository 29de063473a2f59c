// Bound assertions for the far-atomics engine of one home slice.
module pls_far_chk
  import pls_pkg::*;
  import pls_far_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input node_t node,

    input logic       req_valid,
    input logic       req_ready,
    input fab_req_t   req_flit,
    input logic       rsp_valid,
    input logic       rsp_ready,
    input fab_rsp_t   rsp_flit,
    input logic       rd_valid,
    input logic       rd_ready,
    input far_rd_t    rd_flit,
    input logic       rdata_valid,
    input logic       rdata_ready,
    input far_rdata_t rdata_flit,
    input logic       wb_valid,
    input logic       wb_ready,
    input far_wb_t    wb_flit,

    // Internal state
    input logic         [FarTrackers-1:0] open,
    input line_addr_t                     tags         [FarTrackers],
    input logic                           store_valid,
    input far_id_t                        store_entry,
    input far_payload_t                   store_payload,
    input logic                           chain_new,
    input line_addr_t                     chain_line,
    input logic                           step_valid,
    input far_id_t                        step_entry,
    input line_addr_t                     step_line,
    input logic                           stall
);

  localparam int unsigned KeyW = NodeW + TagW;
  localparam int unsigned NumKeys = 1 << KeyW;

  typedef logic [KeyW-1:0] key_t;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic req_fire;
  logic rsp_fire;
  logic wb_fire;
  key_t req_key;
  key_t rsp_key;
  logic in_reset_q;

  assign req_fire = req_valid && req_ready;
  assign rsp_fire = rsp_valid && rsp_ready;
  assign wb_fire  = wb_valid && wb_ready;
  assign req_key  = {req_flit.src, req_flit.tag};
  assign rsp_key  = {rsp_flit.dst, rsp_flit.tag};

  // EXPECTED STATUS CLASS
  // Written from the specification's table, apart from the engine's decode.
  function automatic rsp_status_e reject_status(fab_req_t req);
    int unsigned bytes;
    bytes = 1 << req.size;
    if (req.op != OpAtomic || req.amo > AmoCas || req.size > Size16 ||
        (int'(req.addr[LineOffsetW-1:0]) % bytes) != 0) begin
      return RspError;
    end
    if (req.size == Size16 && req.amo != AmoCas) begin
      return RspUnsupported;
    end
    return RspOk;
  endfunction

  // ATOMICS IN FLIGHT
  logic        [NumKeys-1:0] pending;
  rsp_status_e               expect_st   [NumKeys];
  amo_size_e                 expect_sz   [NumKeys];
  logic                      dup_req;
  logic                      stray_rsp;
  logic                      bad_status;
  logic                      wide_result;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      if (rsp_fire) begin
        pending[rsp_key] <= 1'b0;
      end
      if (req_fire) begin
        pending[req_key]   <= 1'b1;
        expect_st[req_key] <= reject_status(req_flit);
        expect_sz[req_key] <= req_flit.size;
      end
    end
  end

  always_comb begin
    dup_req = req_fire && pending[req_key] && !(rsp_fire && rsp_key == req_key);
    stray_rsp = rsp_fire && !pending[rsp_key];
    bad_status = 1'b0;
    wide_result = 1'b0;
    if (rsp_fire && pending[rsp_key]) begin
      if (expect_st[rsp_key] != RspOk) begin
        bad_status = rsp_flit.status != expect_st[rsp_key] || rsp_flit.result != '0;
      end else begin
        bad_status = rsp_flit.status != RspOk && rsp_flit.status != RspFaultPoison;
        wide_result = rsp_flit.status == RspOk &&
            (rsp_flit.result & ~size_mask(expect_sz[rsp_key])) != '0;
      end
      if (rsp_flit.status == RspFaultPoison && rsp_flit.result != '0) begin
        bad_status = 1'b1;
      end
    end
  end

  // CHAINS
  // Chains per line between their opening and their write-back, open or
  // closed. The write-back of a line needs a closed chain of it.
  int unsigned held          [line_addr_t];
  logic        open_dup;
  logic        store_q;
  far_id_t     store_entry_q;
  logic        read_open;
  logic        wb_unclosed;
  int unsigned wb_open;

  // A chain opens only in the entry just allocated, so checking that entry
  // against every other open entry keeps the property at all times.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_q <= 1'b0;
    end else begin
      store_q <= store_valid;
    end
    store_entry_q <= store_entry;
  end

  always_comb begin
    open_dup = 1'b0;
    if (store_q && open[store_entry_q]) begin
      for (int unsigned e = 0; e < FarTrackers; e++) begin
        if (far_id_t'(e) != store_entry_q && open[e] && tags[e] == tags[store_entry_q]) begin
          open_dup = 1'b1;
        end
      end
    end
  end

  always_comb begin
    read_open = 1'b0;
    wb_open   = 0;
    for (int unsigned e = 0; e < FarTrackers; e++) begin
      if (chain_new && open[e] && tags[e] == chain_line) begin
        read_open = 1'b1;
      end
      if (wb_fire && open[e] && tags[e] == wb_flit.line) begin
        wb_open++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held.delete();
      wb_unclosed <= 1'b0;
    end else begin
      wb_unclosed <= 1'b0;
      if (wb_fire) begin
        if (!held.exists(wb_flit.line) || held[wb_flit.line] <= wb_open) begin
          wb_unclosed <= 1'b1;
        end else begin
          held[wb_flit.line] = held[wb_flit.line] - 1;
        end
      end
      if (chain_new) begin
        held[chain_line] = held.exists(chain_line) ? held[chain_line] + 1 : 1;
      end
    end
  end

  // RESPONSE BOUND
  // Every accepted atomic has a wait count. A valid atomic starts at its
  // chain's read data, or at its join if that data is already back, and counts
  // only cycles in which the execute pipeline moves until it leaves the ALU
  // stage. From then on, and for a rejected atomic from its acceptance, only
  // cycles in which the response port is not held count.
  localparam int unsigned ResultBound = 145;
  localparam int unsigned RejectBound = 6;
  localparam int unsigned StandBound = 2;  // stalls with no port held
  localparam int unsigned NumSlots = 8;  // at most six are in use
  localparam int unsigned WaitW = 8;

  typedef logic [WaitW-1:0] wait_t;
  typedef logic [$clog2(NumSlots)-1:0] slot_id_t;

  logic                       moving;
  logic                       rsp_held;
  logic                       port_held;
  logic                       rdata_fire;

  // Tracker entries
  logic     [FarTrackers-1:0] busy;
  logic     [FarTrackers-1:0] armed;
  far_id_t                    chain_head        [FarTrackers];
  key_t                       entry_key         [FarTrackers];
  wait_t                      entry_wait        [FarTrackers];
  far_id_t                    join_tail;
  logic                       join_armed;

  // Atomics past the ALU stage and rejects
  logic     [   NumSlots-1:0] slot_valid;
  logic     [   NumSlots-1:0] slot_reject;
  key_t                       slot_key          [   NumSlots];
  wait_t                      slot_wait         [   NumSlots];
  logic                       new_reject;
  logic                       result_slot_found;
  logic                       reject_slot_found;
  slot_id_t                   result_slot;
  slot_id_t                   reject_slot;
  logic                       answer_found;
  slot_id_t                   answer_slot;
  logic                       slot_overflow;
  wait_t                      step_wait;

  logic                       result_late;
  logic                       reject_late;
  logic                       step_early;
  wait_t                      stand_q;

  assign moving     = !stall;
  assign rsp_held   = rsp_valid && !rsp_ready;
  assign port_held  = rsp_held || (wb_valid && !wb_ready);
  assign rdata_fire = rdata_valid && rdata_ready;
  assign new_reject = req_fire && reject_status(req_flit) != RspOk;
  assign step_wait  = entry_wait[step_entry] + wait_t'(entry_wait[step_entry] != '1);

  // Chain tail that an arrival joins
  always_comb begin
    join_tail = '0;
    for (int unsigned e = 0; e < FarTrackers; e++) begin
      if (open[e] && tags[e] == chain_line) begin
        join_tail = far_id_t'(e);
      end
    end
  end

  assign join_armed = armed[join_tail] || (rdata_fire && rdata_flit.id == chain_head[join_tail]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= '0;
      armed <= '0;
    end else begin
      for (int unsigned e = 0; e < FarTrackers; e++) begin
        if (busy[e] && !armed[e] && rdata_fire && chain_head[e] == rdata_flit.id) begin
          armed[e]      <= 1'b1;
          entry_wait[e] <= '0;
        end else if (busy[e] && armed[e] && moving && entry_wait[e] != '1) begin
          entry_wait[e] <= entry_wait[e] + 1'b1;
        end
      end

      if (step_valid) begin
        busy[step_entry] <= 1'b0;
      end

      if (store_valid) begin
        busy[store_entry]       <= 1'b1;
        armed[store_entry]      <= !chain_new && join_armed;
        chain_head[store_entry] <= chain_new ? store_entry : chain_head[join_tail];
        entry_key[store_entry]  <= {store_payload.src, store_payload.tag};
        entry_wait[store_entry] <= '0;
      end
    end
  end

  // Free slots and the slot answered
  always_comb begin
    result_slot_found = 1'b0;
    reject_slot_found = 1'b0;
    result_slot       = '0;
    reject_slot       = '0;
    answer_found      = 1'b0;
    answer_slot       = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (!slot_valid[s] && !result_slot_found) begin
        result_slot_found = 1'b1;
        result_slot       = slot_id_t'(s);
      end else if (!slot_valid[s] && !reject_slot_found) begin
        reject_slot_found = 1'b1;
        reject_slot       = slot_id_t'(s);
      end
      if (rsp_fire && slot_valid[s] && slot_key[s] == rsp_key) begin
        answer_found = 1'b1;
        answer_slot  = slot_id_t'(s);
      end
    end
    slot_overflow = (step_valid && !result_slot_found) || (new_reject && !reject_slot_found);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (slot_valid[s] && !rsp_held && slot_wait[s] != '1) begin
          slot_wait[s] <= slot_wait[s] + 1'b1;
        end
      end

      if (answer_found) begin
        slot_valid[answer_slot] <= 1'b0;
      end

      if (step_valid) begin
        slot_valid[result_slot]  <= 1'b1;
        slot_reject[result_slot] <= 1'b0;
        slot_key[result_slot]    <= entry_key[step_entry];
        slot_wait[result_slot]   <= step_wait;
      end

      if (new_reject) begin
        slot_valid[reject_slot]  <= 1'b1;
        slot_reject[reject_slot] <= 1'b1;
        slot_key[reject_slot]    <= req_key;
        slot_wait[reject_slot]   <= '0;
      end
    end
  end

  always_comb begin
    result_late = 1'b0;
    reject_late = 1'b0;
    for (int unsigned e = 0; e < FarTrackers; e++) begin
      if (busy[e] && armed[e] && entry_wait[e] > wait_t'(ResultBound)) begin
        result_late = 1'b1;
      end
    end
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (slot_valid[s] && !slot_reject[s] && slot_wait[s] > wait_t'(ResultBound)) begin
        result_late = 1'b1;
      end
      if (slot_valid[s] && slot_reject[s] && slot_wait[s] > wait_t'(RejectBound)) begin
        reject_late = 1'b1;
      end
    end
  end

  assign step_early = step_valid && !(busy[step_entry] && armed[step_entry]);

  // Stalls not explained by a held port
  always_ff @(posedge clk) begin
    if (!rst_n || moving) begin
      stand_q <= '0;
    end else if (!port_held && stand_q != '1) begin
      stand_q <= stand_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    in_reset_q <= !rst_n;
  end

  // HANDSHAKES
  a_rsp_hold :
  assert property (rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp_flit))
  else $error("far response dropped or changed before ready");

  a_rd_hold :
  assert property (rd_valid && !rd_ready |=> rd_valid && $stable(rd_flit))
  else $error("line read dropped or changed before ready");

  a_wb_hold :
  assert property (wb_valid && !wb_ready |=> wb_valid && $stable(wb_flit))
  else $error("write-back dropped or changed before ready");

  // RESET
  a_reset_closed :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !req_ready && !rdata_ready)
  else $error("far engine accepts a transfer in reset");

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
                   !rst_n |-> !rsp_valid && !rd_valid && !wb_valid)
  else $error("far engine offers a transfer in reset");

  a_reset_no_chain :
  assert property (in_reset_q && rst_n |-> open == '0)
  else $error("open chain after reset");

  // ONE ANSWER PER ATOMIC
  a_req_unique :
  assert property (!dup_req)
  else $error("atomic accepted with a requester tag already in flight");

  a_rsp_once :
  assert property (!stray_rsp)
  else $error("far response without an atomic in flight");

  a_rsp_status :
  assert property (!bad_status)
  else $error("far response status or zero result wrong for its request");

  a_rsp_width :
  assert property (!wide_result)
  else $error("far result has bits above the size");

  a_rsp_source :
  assert property (rsp_valid |-> rsp_flit.src == node)
  else $error("far response without the engine's node");

  // CHAIN RULES
  a_one_open_chain :
  assert property (!open_dup)
  else $error("two open chains on one line");

  a_no_read_open :
  assert property (!read_open)
  else $error("line read while the line has an open chain");

  a_wb_closed :
  assert property (!wb_unclosed)
  else $error("write-back of a line without a closed chain");

  a_step_line :
  assert property (step_valid |-> tags[step_entry] == step_line)
  else $error("executing atomic and its tracker tag disagree");

  // RESPONSE TIME
  a_rsp_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !result_late)
  else $error("far atomic not answered within %0d counted cycles", ResultBound);

  a_reject_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !reject_late)
  else $error("rejected far atomic not answered within %0d counted cycles", RejectBound);

  a_stand_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stand_q <= wait_t'(StandBound))
  else $error("far pipeline stalled with no port held");

  a_step_armed :
  assert property (@(posedge clk) disable iff (!rst_n) !step_early)
  else $error("atomic left the ALU stage before its chain's read data");

  a_slot_room :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_overflow)
  else $error("more atomics between the ALU stage and the response port than its queues hold");

  // COVERAGE
  c_poison :
  cover property (rsp_fire && rsp_flit.status == RspFaultPoison);

  c_reject :
  cover property (rsp_fire && rsp_flit.status == RspUnsupported);

  c_read_before_wb :
  cover property (chain_new && held.exists(chain_line) && held[chain_line] != 0);

endmodule

bind pls_far pls_far_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .node         (node),
    .req_valid    (far_req.valid),
    .req_ready    (far_req.ready),
    .req_flit     (far_req.flit),
    .rsp_valid    (far_rsp.valid),
    .rsp_ready    (far_rsp.ready),
    .rsp_flit     (far_rsp.flit),
    .rd_valid     (far_rd.valid),
    .rd_ready     (far_rd.ready),
    .rd_flit      (far_rd.flit),
    .rdata_valid  (far_rdata.valid),
    .rdata_ready  (far_rdata.ready),
    .rdata_flit   (far_rdata.flit),
    .wb_valid     (far_wb.valid),
    .wb_ready     (far_wb.ready),
    .wb_flit      (far_wb.flit),
    .open         (u_track.open_q),
    .tags         (u_track.tag_q),
    .store_valid  (chain.store_valid),
    .store_entry  (chain.store_entry),
    .store_payload(chain.store_payload),
    .chain_new    (rd_push.valid),
    .chain_line   (rd_push.flit.line),
    .step_valid   (chain.step_valid),
    .step_entry   (chain.step_entry),
    .step_line    (chain.step_line),
    .stall        (u_exec.stall)
);
