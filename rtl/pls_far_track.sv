// Tracker entries, line tags and same-line chains of one far-atomics engine.
module pls_far_track
  import pls_pkg::*;
  import pls_far_pkg::*;
(
    input logic clk,
    input logic rst_n,

    pls_chan_if.rx far_req,     // fab_req_t
    pls_chan_if.tx rd_push,     // far_rd_t
    pls_chan_if.tx reject_push, // far_reject_t

    input logic       line_wanted_valid,
    input line_addr_t line_wanted,

    pls_far_if.track chain
);

  // ARRIVAL STAGE
  logic         arrival_valid_q;
  far_arrival_t arrival_q;
  rsp_status_e  arrival_status;
  logic         arrival_reject;
  logic         arrival_take;
  logic         allocate;

  // FREE LIST
  far_id_t      free_q          [FarTrackers];
  far_id_t      free_head_q;
  far_id_t      free_tail_q;
  far_count_t   free_count_q;
  far_id_t      alloc_entry;

  // ENTRIES
  line_addr_t   tag_q           [FarTrackers];
  far_id_t      next_q          [FarTrackers];
  // An open entry is the tail of a chain that later atomics may join
  far_vec_t     open_q;
  far_vec_t     next_valid_q;

  // LINE WANTED
  logic         wanted_valid_q;
  line_addr_t   wanted_line_q;

  // COMPARE
  far_vec_t     arrival_hit;
  far_vec_t     wanted_hit;
  logic         join_chain;
  logic         join_closed;
  logic         close;

  // ARRIVAL
  // The compare, the link and the allocation share the arrival cycle. Ready
  // comes from flops only, so an atomic that will join still needs room in
  // the read queue.
  assign arrival_status = far_status(
      arrival_q.op,
      arrival_q.payload.amo,
      arrival_q.payload.size,
      arrival_q.payload.offset[LaneOffsetW-1:0]
  );
  assign arrival_reject = arrival_status != RspOk;
  assign arrival_take = arrival_valid_q &&
      (arrival_reject ? reject_push.ready : (free_count_q != '0 && rd_push.ready && !chain.hold));
  assign allocate = arrival_take && !arrival_reject;

  assign far_req.ready = rst_n && (!arrival_valid_q || arrival_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_valid_q <= 1'b0;
    end else if (far_req.ready) begin
      arrival_valid_q <= far_req.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (far_req.valid && far_req.ready) begin
      arrival_q.op              <= far_req.flit.op;
      arrival_q.line            <= far_req.flit.addr[PaW-1:LineOffsetW];
      arrival_q.payload.amo     <= far_req.flit.amo;
      arrival_q.payload.size    <= far_req.flit.size;
      arrival_q.payload.offset  <= far_req.flit.addr[LineOffsetW-1:0];
      arrival_q.payload.operand <= far_req.flit.operand;
      arrival_q.payload.compare <= far_req.flit.compare;
      arrival_q.payload.src     <= far_req.flit.src;
      arrival_q.payload.tag     <= far_req.flit.tag;
    end
  end

  // REJECTS
  assign reject_push.valid       = arrival_valid_q && arrival_reject;
  assign reject_push.flit.dst    = arrival_q.payload.src;
  assign reject_push.flit.tag    = arrival_q.payload.tag;
  assign reject_push.flit.status = arrival_status;

  // TAG COMPARE
  always_comb begin
    for (int unsigned e = 0; e < FarTrackers; e++) begin
      arrival_hit[e] = open_q[e] && tag_q[e] == arrival_q.line;
      wanted_hit[e]  = wanted_valid_q && open_q[e] && tag_q[e] == wanted_line_q;
    end
  end

  assign join_chain = arrival_hit != '0;
  assign join_closed = wanted_valid_q && wanted_line_q == arrival_q.line;

  // LINE READ
  assign rd_push.valid = allocate && !join_chain;
  assign rd_push.flit.line = arrival_q.line;
  assign rd_push.flit.id = alloc_entry;

  // PAYLOAD STORE
  assign alloc_entry = free_q[free_head_q];
  assign chain.store_valid = allocate;
  assign chain.store_entry = alloc_entry;
  assign chain.store_payload = arrival_q.payload;

  // STEP
  // The atomic leaving the ALU either hands its line to the next atomic of
  // its chain or closes the chain. An arrival joining that atomic in the same
  // cycle counts as waiting, and its payload is passed alongside because the
  // array write lands only at the end of the cycle.
  assign chain.step_link = allocate && open_q[chain.step_entry] &&
      chain.step_line == arrival_q.line;
  assign chain.step_forward = next_valid_q[chain.step_entry] || chain.step_link;
  assign chain.step_next = next_valid_q[chain.step_entry] ? next_q[chain.step_entry] : alloc_entry;
  assign chain.link_payload = arrival_q.payload;
  assign close = chain.step_valid && !chain.step_forward;

  assign chain.head_line = tag_q[chain.head_entry];

  // CHAIN STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q       <= '0;
      next_valid_q <= '0;
    end else begin
      for (int unsigned e = 0; e < FarTrackers; e++) begin
        if (allocate && alloc_entry == far_id_t'(e)) begin
          open_q[e]       <= !join_closed;
          next_valid_q[e] <= 1'b0;
        end else begin
          if ((allocate && arrival_hit[e]) || wanted_hit[e] ||
              (close && chain.step_entry == far_id_t'(e))) begin
            open_q[e] <= 1'b0;
          end
          if (allocate && arrival_hit[e]) begin
            next_valid_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      tag_q[alloc_entry] <= arrival_q.line;
    end
    for (int unsigned e = 0; e < FarTrackers; e++) begin
      if (allocate && arrival_hit[e]) begin
        next_q[e] <= alloc_entry;
      end
    end
  end

  // FREE LIST
  // An entry returns once its atomic has left the ALU stage.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < FarTrackers; e++) begin
        free_q[e] <= far_id_t'(e);
      end
      free_head_q  <= '0;
      free_tail_q  <= '0;
      free_count_q <= far_count_t'(FarTrackers);
    end else begin
      if (chain.step_valid) begin
        free_q[free_tail_q] <= chain.step_entry;
        free_tail_q         <= free_tail_q + 1'b1;
      end
      if (allocate) begin
        free_head_q <= free_head_q + 1'b1;
      end
      free_count_q <= free_count_q + far_count_t'(chain.step_valid) - far_count_t'(allocate);
    end
  end

  // LINE WANTED
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wanted_valid_q <= 1'b0;
    end else begin
      wanted_valid_q <= line_wanted_valid;
    end
  end

  always_ff @(posedge clk) begin
    wanted_line_q <= line_wanted;
  end

endmodule
