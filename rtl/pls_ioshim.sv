// Root-port shim that keeps PCIe order on inbound traffic and drains the port on stop.
module pls_ioshim
  import pls_pkg::*;
#(
    parameter int unsigned HOLD_DEPTH = 16  // posted writes held while stopped
) (
    input logic   clk,
    input logic   rst_n,
    input node_t  node,        // this root port's agent
    input timer_t settle_time,

    // DEVICE SIDE, pcie_tlp_t, each class presented independently
    pls_chan_if.rx rp_in_p,    // DMA writes
    pls_chan_if.rx rp_in_np,   // DMA reads
    pls_chan_if.rx rp_in_cpl,  // completions of MMIO reads
    pls_chan_if.tx rp_out_p,   // MMIO writes
    pls_chan_if.tx rp_out_np,  // MMIO reads
    pls_chan_if.tx rp_out_cpl, // DMA read data

    // FABRIC SIDE
    pls_chan_if.tx fb_req,      // fab_req_t, DMA requests into the fabric
    pls_chan_if.rx fb_rsp,      // fab_rsp_t, DMA write completions
    pls_chan_if.rx fb_din,      // fab_data_t, DMA read data
    pls_chan_if.rx fb_tgt,      // fab_req_t, MMIO requests to this root port
    pls_chan_if.tx fb_tgt_rsp,  // fab_rsp_t, MMIO write completions
    pls_chan_if.tx fb_tgt_data, // fab_data_t, MMIO read completions

    pls_stop_if.agent stop
);

  // Fabric tags are split in two pools. The top bit marks a read.
  localparam int unsigned SlotW = TagW - 1;
  localparam int unsigned PoolTags = 1 << SlotW;
  localparam int unsigned HoldCountW = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned StageCountW = $clog2(3);
  localparam int unsigned OrderW = StampW + 4;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [OrderW-1:0] order_t;  // stamp extended past its wrap

  typedef struct packed {
    paddr_t   addr;
    line_be_t byte_en;
    line_t    data;
    logic     poison;
  } posted_t;

  typedef struct packed {
    logic     write;
    paddr_t   addr;
    tag_t     tag;
    line_be_t byte_en;
    line_t    data;
    logic     poison;
  } dma_req_t;

  // Completions carry only what varies. The rest is constant per port.
  typedef struct packed {
    node_t    dst;
    tag_t     tag;
    line_t    data;
    line_be_t byte_en;
    logic     poison;
    logic     debt;
  } mmio_cpl_t;

  typedef struct packed {
    tag_t     tag;
    line_be_t byte_en;
    line_t    data;
    logic     poison;
    logic     error;
  } dma_cpl_t;

  // Link order of two extended stamps, true when a was assigned before b
  function automatic logic older(order_t a, order_t b);
    order_t diff;
    diff = b - a;
    return (diff != '0) && !diff[OrderW-1];
  endfunction

  function automatic order_t extend(stamp_t stamp, order_t mark);
    stamp_t offset;
    offset = stamp - mark[StampW-1:0];
    return mark + {{(OrderW - StampW) {offset[StampW-1]}}, offset};
  endfunction

  function automatic slot_t first_free(logic [PoolTags-1:0] busy);
    slot_t slot;
    slot = '0;
    for (int i = PoolTags - 1; i >= 0; i--) begin
      if (!busy[i]) begin
        slot = slot_t'(i);
      end
    end
    return slot;
  endfunction

  // RESET AND SETTLE
  // Tags are handed out only after the settle time, so a late completion of a
  // transaction forwarded before a reset cannot match a new one.
  timer_t settle_q;
  logic   settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_q <= settle_time;
    end else if (!settled) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign settled = settle_q == '0;

  // LINK ORDER MARK
  // Stamps are extended against the newest stamp taken so far. Every offered
  // stamp lies within 128 of the mark, while a write forwarded long ago can lie
  // further back than a plain stamp compare reaches. The mark starts from the first
  // stamp offered after reset, and nothing is taken until it is set.
  order_t mark_q;
  order_t mark_next;
  logic   mark_valid_q;
  order_t p_order;
  order_t np_order;
  order_t cpl_order;
  logic   posted_take;
  logic   read_go;
  logic   cpl_take;

  assign p_order   = extend(rp_in_p.flit.stamp, mark_q);
  assign np_order  = extend(rp_in_np.flit.stamp, mark_q);
  assign cpl_order = extend(rp_in_cpl.flit.stamp, mark_q);

  always_comb begin
    mark_next = mark_q;
    if (posted_take && older(mark_next, p_order)) begin
      mark_next = p_order;
    end
    if (read_go && older(mark_next, np_order)) begin
      mark_next = np_order;
    end
    if (cpl_take && older(mark_next, cpl_order)) begin
      mark_next = cpl_order;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
      mark_q       <= '0;
    end else if (!mark_valid_q) begin
      mark_valid_q <= rp_in_p.valid || rp_in_np.valid || rp_in_cpl.valid;
      if (rp_in_p.valid) begin
        mark_q <= order_t'(rp_in_p.flit.stamp);
      end else if (rp_in_np.valid) begin
        mark_q <= order_t'(rp_in_np.flit.stamp);
      end else begin
        mark_q <= order_t'(rp_in_cpl.flit.stamp);
      end
    end else begin
      mark_q <= mark_next;
    end
  end

  // POSTED HOLD BUFFER
  // Stamps sit in flops beside the payload RAM so that the oldest held stamp
  // is visible from the cycle after the write arrives.
  posted_t                  hold_in;
  posted_t                  hold_head;
  order_t                   hold_order;
  logic                     hold_stamp_valid;
  logic                     hold_head_valid;
  logic                     hold_stamp_space;
  logic                     hold_data_space;
  logic                     hold_pop;
  logic    [HoldCountW-1:0] hold_stamp_count;
  logic    [HoldCountW-1:0] hold_data_count;

  assign hold_in.addr    = rp_in_p.flit.addr;
  assign hold_in.byte_en = rp_in_p.flit.byte_en;
  assign hold_in.data    = rp_in_p.flit.data;
  assign hold_in.poison  = rp_in_p.flit.poison;

  assign rp_in_p.ready   = mark_valid_q && hold_stamp_space && hold_data_space;
  assign posted_take     = rp_in_p.valid && rp_in_p.ready;

  pls_fifo #(
      .T    (order_t),
      .DEPTH(HOLD_DEPTH)
  ) u_hold_stamp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (posted_take),
      .in_ready (hold_stamp_space),
      .in_data  (p_order),
      .out_valid(hold_stamp_valid),
      .out_ready(hold_pop),
      .out_data (hold_order),
      .count    (hold_stamp_count)
  );

  pls_fifo #(
      .T    (posted_t),
      .DEPTH(HOLD_DEPTH)
  ) u_hold_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (posted_take),
      .in_ready (hold_data_space),
      .in_data  (hold_in),
      .out_valid(hold_head_valid),
      .out_ready(hold_pop),
      .out_data (hold_head),
      .count    (hold_data_count)
  );

  // FORWARDED TRANSACTIONS
  logic   [PoolTags-1:0] posted_busy_q;
  order_t                posted_order_q   [PoolTags];
  logic   [PoolTags-1:0] read_busy_q;
  tag_t                  read_device_tag_q[PoolTags];
  slot_t                 posted_free;
  slot_t                 read_free;

  assign posted_free = first_free(posted_busy_q);
  assign read_free   = first_free(read_busy_q);

  // ORDER AGAINST POSTED WRITES
  // A posted write is ahead of stamp s if it is held, offered on rp_in_p, or
  // forwarded and not yet complete, with a smaller stamp. The root port keeps
  // rp_in_p valid while it owes such a write, so its head stands for them all.
  logic held_before_np;
  logic held_before_cpl;
  logic flight_before_np;
  logic flight_before_cpl;
  logic flight_any;
  logic hold_ahead_np;
  logic offer_ahead_np;
  logic hold_ahead_cpl;
  logic offer_ahead_cpl;

  assign hold_ahead_np   = hold_stamp_valid && older(hold_order, np_order);
  assign offer_ahead_np  = rp_in_p.valid && older(p_order, np_order);
  assign hold_ahead_cpl  = hold_stamp_valid && older(hold_order, cpl_order);
  assign offer_ahead_cpl = rp_in_p.valid && older(p_order, cpl_order);
  assign held_before_np  = hold_ahead_np || offer_ahead_np;
  assign held_before_cpl = hold_ahead_cpl || offer_ahead_cpl;

  always_comb begin
    flight_before_np  = 1'b0;
    flight_before_cpl = 1'b0;
    for (int i = 0; i < PoolTags; i++) begin
      flight_before_np |= posted_busy_q[i] && older(posted_order_q[i], np_order);
      flight_before_cpl |= posted_busy_q[i] && older(posted_order_q[i], cpl_order);
    end
  end

  assign flight_any = posted_busy_q != '0;

  // OUTBOUND MMIO
  logic  cpl_hit;
  logic  cpl_rmw;
  logic  cpl_stale;
  logic  cpl_release;
  node_t cpl_requester;
  tag_t  cpl_requester_tag;
  logic  cpl_deliver;
  logic  device_reads_busy;

  pls_ioshim_tgt u_tgt (
      .clk                 (clk),
      .rst_n               (rst_n),
      .node                (node),
      .settled             (settled),
      .stopped             (stop.stop),
      .fb_tgt              (fb_tgt),
      .fb_tgt_rsp          (fb_tgt_rsp),
      .rp_out_p            (rp_out_p),
      .rp_out_np           (rp_out_np),
      .lookup_tag          (rp_in_cpl.flit.tag),
      .lookup_hit          (cpl_hit),
      .lookup_rmw          (cpl_rmw),
      .lookup_stale        (cpl_stale),
      .lookup_requester    (cpl_requester),
      .lookup_requester_tag(cpl_requester_tag),
      .release_valid       (cpl_release),
      .device_reads_busy   (device_reads_busy)
  );

  // INBOUND COMPLETIONS
  // While stopped, the executor's completion passes held writes and carries
  // the debt. Any other completion belongs to a requester that is still
  // draining, so it waits until the writes ahead of it and every write
  // already forwarded have completed, and only then lets the drain finish.
  mmio_cpl_t                   cpl_out;
  mmio_cpl_t                   cpl_out_head;
  logic                        cpl_out_space;
  logic                        cpl_passes;
  logic                        cpl_drains;
  logic                        cpl_blocked;
  logic                        cpl_debt;
  logic      [StageCountW-1:0] cpl_out_count;

  assign cpl_passes = stop.stop && cpl_rmw;
  assign cpl_drains = stop.stop && !cpl_rmw;
  assign cpl_blocked = held_before_cpl || (cpl_drains ? flight_any : flight_before_cpl);
  assign cpl_debt = held_before_cpl || flight_before_cpl;

  // A completion with no matching read is stale from before a reset, and one
  // of an expired executor read has nobody waiting for it. Both are dropped.
  assign rp_in_cpl.ready = rst_n && mark_valid_q && (!cpl_hit || cpl_stale ||
                           (cpl_out_space && (cpl_passes || !cpl_blocked)));
  assign cpl_take = rp_in_cpl.valid && rp_in_cpl.ready;
  assign cpl_release = cpl_take && cpl_hit;
  assign cpl_deliver = cpl_release && !cpl_stale;

  assign cpl_out.dst = cpl_requester;
  assign cpl_out.tag = cpl_requester_tag;
  assign cpl_out.data = rp_in_cpl.flit.data;
  assign cpl_out.byte_en = rp_in_cpl.flit.byte_en;
  assign cpl_out.poison = rp_in_cpl.flit.poison || rp_in_cpl.flit.error;
  assign cpl_out.debt = cpl_passes && cpl_debt;

  pls_fifo #(
      .T    (mmio_cpl_t),
      .DEPTH(2)
  ) u_cpl_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cpl_deliver),
      .in_ready (cpl_out_space),
      .in_data  (cpl_out),
      .out_valid(fb_tgt_data.valid),
      .out_ready(fb_tgt_data.ready),
      .out_data (cpl_out_head),
      .count    (cpl_out_count)
  );

  always_comb begin
    fb_tgt_data.flit         = '0;
    fb_tgt_data.flit.kind    = DataRead;
    fb_tgt_data.flit.dst     = cpl_out_head.dst;
    fb_tgt_data.flit.src     = node;
    fb_tgt_data.flit.tag     = cpl_out_head.tag;
    fb_tgt_data.flit.data    = cpl_out_head.data;
    fb_tgt_data.flit.byte_en = cpl_out_head.byte_en;
    fb_tgt_data.flit.poison  = cpl_out_head.poison;
    fb_tgt_data.flit.debt    = cpl_out_head.debt;
  end

  // A device read counts as open until its completion has left for the fabric
  logic [1:0] data_waiting_q;
  logic       data_in_own;
  logic       data_out_own;

  assign data_in_own = cpl_deliver && !cpl_rmw;
  assign data_out_own = fb_tgt_data.valid && fb_tgt_data.ready && !is_rmw_node(
      fb_tgt_data.flit.dst
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_waiting_q <= '0;
    end else begin
      data_waiting_q <= data_waiting_q + 2'(data_in_own) - 2'(data_out_own);
    end
  end

  // ORDER DEBT
  logic   debt_q;
  order_t debt_order_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !stop.stop) begin
      debt_q <= 1'b0;
    end else if (cpl_deliver && cpl_passes && cpl_debt) begin
      debt_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_deliver && cpl_passes && cpl_debt) begin
      debt_order_q <= cpl_order;
    end
  end

  // POSTED WRITE RELEASE
  // Stopped, a write moves only to clear the way for a draining completion,
  // to keep posted credits flowing while a device read is outstanding, or in
  // a flush of the writes older than the last completion that passed them.
  // Once the port has acknowledged, an outstanding device read no longer
  // releases writes, because its socket may be the last one still draining
  // and nothing but pushes and flushes may enter the fabric after the ack. A
  // restarted socket meets this often, since reads from running sockets reach
  // it while its hold buffer fills during the settle time.
  logic ack_q;
  logic cpl_waiting;
  logic posted_allowed;
  logic posted_ready;
  logic read_ready;
  logic posted_go;
  logic read_turn_q;
  logic stage_space;
  logic posted_free_any;
  logic read_free_any;
  logic read_clear;

  assign cpl_waiting = rp_in_cpl.valid && cpl_hit && cpl_drains;

  always_comb begin
    if (!stop.stop) begin
      posted_allowed = 1'b1;
    end else if (cpl_waiting) begin
      posted_allowed = older(hold_order, cpl_order);
    end else begin
      posted_allowed = (device_reads_busy && !ack_q) ||
          (stop.flush && debt_q && older(hold_order, debt_order_q));
    end
  end

  assign posted_free_any = !(&posted_busy_q);
  assign read_free_any = !(&read_busy_q);
  assign read_clear = !held_before_np && !flight_before_np;
  assign posted_ready    = hold_head_valid && posted_allowed && settled && posted_free_any &&
                           stage_space;
  assign read_ready      = rp_in_np.valid && mark_valid_q && !stop.stop && settled &&
                           read_free_any && stage_space && read_clear;

  assign posted_go = posted_ready && (!read_ready || !read_turn_q);
  assign read_go = read_ready && (!posted_ready || read_turn_q);
  assign hold_pop = posted_go;
  assign rp_in_np.ready = read_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_turn_q <= 1'b0;
    end else if (posted_go || read_go) begin
      read_turn_q <= posted_go;
    end
  end

  // FABRIC REQUEST STAGE
  dma_req_t stage_in;
  dma_req_t stage_out;

  always_comb begin
    stage_in = '0;
    if (posted_go) begin
      stage_in.write   = 1'b1;
      stage_in.addr    = hold_head.addr;
      stage_in.tag     = {1'b0, posted_free};
      stage_in.byte_en = hold_head.byte_en;
      stage_in.data    = hold_head.data;
      stage_in.poison  = hold_head.poison;
    end else begin
      stage_in.addr    = rp_in_np.flit.addr;
      stage_in.tag     = {1'b1, read_free};
      stage_in.byte_en = rp_in_np.flit.byte_en;
    end
  end

  // One entry, refilled in the cycle it drains, so a request is offered to
  // the fabric in the cycle after it is chosen and never waits behind a
  // stop that came later.
  logic stage_valid_q;

  assign stage_space  = rst_n && (!stage_valid_q || fb_req.ready);
  assign fb_req.valid = rst_n && stage_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (stage_space) begin
      stage_valid_q <= posted_go || read_go;
    end
  end

  always_ff @(posedge clk) begin
    if (posted_go || read_go) begin
      stage_out <= stage_in;
    end
  end

  always_comb begin
    fb_req.flit         = '0;
    fb_req.flit.op      = stage_out.write ? OpWriteUnique : OpReadShared;
    fb_req.flit.attr    = AttrWriteBack;
    fb_req.flit.attr_hi = AttrWriteBack;
    fb_req.flit.addr    = stage_out.addr;
    fb_req.flit.src     = node;
    fb_req.flit.tag     = stage_out.tag;
    fb_req.flit.byte_en = stage_out.byte_en;
    fb_req.flit.data    = stage_out.data;
    fb_req.flit.poison  = stage_out.poison;
  end

  // FABRIC COMPLETIONS
  // Write completions only clear their tag. Read data and failed reads share
  // rp_out_cpl and take turns when both are waiting.
  slot_t                      rsp_slot;
  slot_t                      din_slot;
  logic                       rsp_for_read;
  logic                       rsp_posted_hit;
  logic                       rsp_read_hit;
  logic                       din_hit;
  logic                       din_grant;
  logic                       rsp_grant;
  logic                       error_turn_q;
  logic                       dev_cpl_space;
  logic                       dev_cpl_push;
  dma_cpl_t                   dev_cpl;
  dma_cpl_t                   dev_cpl_head;
  logic     [StageCountW-1:0] dev_cpl_count;

  assign rsp_slot = fb_rsp.flit.tag[SlotW-1:0];
  assign din_slot = fb_din.flit.tag[SlotW-1:0];
  assign rsp_for_read = fb_rsp.flit.tag[TagW-1];
  assign rsp_posted_hit = fb_rsp.valid && !rsp_for_read && posted_busy_q[rsp_slot];
  assign rsp_read_hit = fb_rsp.valid && rsp_for_read && read_busy_q[rsp_slot];
  assign din_hit        = fb_din.valid && fb_din.flit.kind == DataRead &&
                          fb_din.flit.tag[TagW-1] && read_busy_q[din_slot];

  assign din_grant = din_hit && (!rsp_read_hit || !error_turn_q);
  assign rsp_grant = rsp_read_hit && !din_grant;
  assign dev_cpl_push = (din_grant || rsp_grant) && dev_cpl_space;

  // Completions that match nothing are stale and taken at once
  assign fb_din.ready = rst_n && (!din_hit || (din_grant && dev_cpl_space));
  assign fb_rsp.ready = rst_n && (!rsp_read_hit || (rsp_grant && dev_cpl_space));

  always_comb begin
    dev_cpl = '0;
    if (din_grant) begin
      dev_cpl.tag     = read_device_tag_q[din_slot];
      dev_cpl.byte_en = fb_din.flit.byte_en;
      dev_cpl.data    = fb_din.flit.data;
      dev_cpl.poison  = fb_din.flit.poison;
    end else begin
      dev_cpl.tag   = read_device_tag_q[rsp_slot];
      dev_cpl.error = 1'b1;
    end
  end

  pls_fifo #(
      .T    (dma_cpl_t),
      .DEPTH(2)
  ) u_dev_cpl (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dev_cpl_push),
      .in_ready (dev_cpl_space),
      .in_data  (dev_cpl),
      .out_valid(rp_out_cpl.valid),
      .out_ready(rp_out_cpl.ready),
      .out_data (dev_cpl_head),
      .count    (dev_cpl_count)
  );

  always_comb begin
    rp_out_cpl.flit         = '0;
    rp_out_cpl.flit.tag     = dev_cpl_head.tag;
    rp_out_cpl.flit.byte_en = dev_cpl_head.byte_en;
    rp_out_cpl.flit.data    = dev_cpl_head.data;
    rp_out_cpl.flit.poison  = dev_cpl_head.poison;
    rp_out_cpl.flit.error   = dev_cpl_head.error;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_turn_q <= 1'b0;
    end else if (dev_cpl_push) begin
      error_turn_q <= din_grant && rsp_read_hit;
    end
  end

  // TAG TABLES
  // A tag is set from a free slot and cleared from a busy one, so a set and a
  // clear in one cycle never meet on the same slot.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      posted_busy_q <= '0;
      read_busy_q   <= '0;
    end else begin
      if (rsp_posted_hit && fb_rsp.ready) begin
        posted_busy_q[rsp_slot] <= 1'b0;
      end
      if (din_grant && dev_cpl_space) begin
        read_busy_q[din_slot] <= 1'b0;
      end
      if (rsp_grant && dev_cpl_space) begin
        read_busy_q[rsp_slot] <= 1'b0;
      end
      if (posted_go) begin
        posted_busy_q[posted_free] <= 1'b1;
      end
      if (read_go) begin
        read_busy_q[read_free] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (posted_go) begin
      posted_order_q[posted_free] <= hold_order;
    end
    if (read_go) begin
      read_device_tag_q[read_free] <= rp_in_np.flit.tag;
    end
  end

  // STOP ACKNOWLEDGE AND FLUSH
  logic flush_done_q;
  logic drained;
  logic hold_owed;  // held write older than the last debt
  logic offer_owed;
  logic flushed;

  assign drained = settled && !flight_any && (read_busy_q == '0) && !device_reads_busy &&
                   (data_waiting_q == '0) &&
                   !posted_go && !read_go;

  assign hold_owed = hold_stamp_valid && older(hold_order, debt_order_q);
  assign offer_owed = rp_in_p.valid && older(p_order, debt_order_q);
  assign flushed = !debt_q || (!hold_owed && !offer_owed && !flight_any);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q        <= 1'b0;
      flush_done_q <= 1'b0;
    end else begin
      ack_q        <= stop.stop && (ack_q || drained);
      flush_done_q <= stop.flush && (flush_done_q || flushed);
    end
  end

  // Both are held low through reset, before the first edge clears the flops
  assign stop.ack        = rst_n && ack_q;
  assign stop.flush_done = rst_n && flush_done_q;
  assign stop.debt       = rst_n && debt_q;

  // Levels and pool state are read by the bound checker only
  logic unused;
  assign unused = ^{hold_stamp_count, hold_data_count, cpl_out_count, dev_cpl_count};

endmodule
