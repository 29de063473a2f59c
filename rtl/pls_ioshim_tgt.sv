// Outbound MMIO path of the root-port shim and its table of device-side read tags.
module pls_ioshim_tgt
  import pls_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input node_t node,
    input logic  settled,  // device tags may be handed out
    input logic  stopped,  // stop as the port sees it

    pls_chan_if.rx fb_tgt,      // fab_req_t
    pls_chan_if.tx fb_tgt_rsp,  // fab_rsp_t
    pls_chan_if.tx rp_out_p,    // pcie_tlp_t
    pls_chan_if.tx rp_out_np,   // pcie_tlp_t

    // COMPLETION LOOKUP
    input tag_t lookup_tag,
    output logic lookup_hit,
    output logic lookup_rmw,
    output logic lookup_stale,  // executor read outstanding across an open cycle
    output node_t lookup_requester,
    output tag_t lookup_requester_tag,
    input logic release_valid,  // completion for lookup_tag taken

    output logic device_reads_busy  // a read not from the executor is outstanding
);

  localparam int unsigned DeviceTags = 32;
  localparam int unsigned SlotW = $clog2(DeviceTags);
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  typedef logic [SlotW-1:0] slot_t;

  typedef struct packed {
    fab_op_e  op;
    paddr_t   addr;
    node_t    src;
    tag_t     tag;
    line_be_t byte_en;
    line_t    data;
    logic     poison;
  } mmio_req_t;

  // A write completion carries no result and always leaves from this node
  typedef struct packed {
    node_t dst;
    tag_t  tag;
    logic  error;
  } write_rsp_t;

  // REQUEST QUEUE
  mmio_req_t              arriving;
  mmio_req_t              head;
  logic                   head_valid;
  logic                   head_pop;
  logic      [CountW-1:0] queue_count;

  assign arriving.op      = fb_tgt.flit.op;
  assign arriving.addr    = fb_tgt.flit.addr;
  assign arriving.src     = fb_tgt.flit.src;
  assign arriving.tag     = fb_tgt.flit.tag;
  assign arriving.byte_en = fb_tgt.flit.byte_en;
  assign arriving.data    = fb_tgt.flit.data;
  assign arriving.poison  = fb_tgt.flit.poison;

  pls_fifo #(
      .T    (mmio_req_t),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fb_tgt.valid),
      .in_ready (fb_tgt.ready),
      .in_data  (arriving),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (queue_count)
  );

  logic head_write;
  logic head_read;

  // Coherent DMA ops from a peer root port are taken as MMIO accesses too
  assign head_write = head.op inside {OpWriteNoSnoop, OpWriteUnique};
  assign head_read  = head.op inside {OpReadNoSnoop, OpReadShared};

  // WRITE COMPLETIONS
  write_rsp_t              rsp_in;
  write_rsp_t              rsp_head;
  fab_rsp_t                rsp;
  logic                    rsp_push;
  logic                    rsp_space;
  logic       [CountW-1:0] rsp_count;

  pls_fifo #(
      .T    (write_rsp_t),
      .DEPTH(QueueDepth)
  ) u_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_push),
      .in_ready (rsp_space),
      .in_data  (rsp_in),
      .out_valid(fb_tgt_rsp.valid),
      .out_ready(fb_tgt_rsp.ready),
      .out_data (rsp_head),
      .count    (rsp_count)
  );

  always_comb begin
    rsp        = '0;
    rsp.dst    = rsp_head.dst;
    rsp.src    = node;
    rsp.tag    = rsp_head.tag;
    rsp.status = rsp_head.error ? RspError : RspOk;
  end

  assign fb_tgt_rsp.flit = rsp;

  // POSTED WRITES
  // Only the queue head fills the response FIFO, so a write offered with room
  // for its response keeps that room until the root port takes it.
  logic write_fire;
  logic other_fire;

  assign rp_out_p.valid        = head_valid && head_write && rsp_space;
  assign rp_out_p.flit.stamp   = '0;
  assign rp_out_p.flit.addr    = head.addr;
  assign rp_out_p.flit.tag     = '0;
  assign rp_out_p.flit.byte_en = head.byte_en;
  assign rp_out_p.flit.data    = head.data;
  assign rp_out_p.flit.poison  = head.poison;
  assign rp_out_p.flit.error   = 1'b0;
  assign write_fire            = rp_out_p.valid && rp_out_p.ready;

  assign other_fire            = head_valid && !head_write && !head_read && rsp_space;
  assign rsp_push              = write_fire || other_fire;

  assign rsp_in.dst            = head.src;
  assign rsp_in.tag            = head.tag;
  assign rsp_in.error          = !write_fire;

  // NON-POSTED READS
  logic  [DeviceTags-1:0] busy_q;
  logic  [DeviceTags-1:0] rmw_q;
  logic  [DeviceTags-1:0] stale_q;
  node_t                  requester_q    [DeviceTags];
  tag_t                   requester_tag_q[DeviceTags];
  slot_t                  free_slot;
  logic                   free_found;
  logic                   offer_held_q;
  slot_t                  offer_slot_q;
  slot_t                  read_slot;
  logic                   read_fire;

  always_comb begin
    free_slot  = '0;
    free_found = 1'b0;
    for (int i = DeviceTags - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        free_slot  = slot_t'(i);
        free_found = 1'b1;
      end
    end
  end

  // A read offered to the root port keeps its tag until taken, because a
  // lower tag freed meanwhile would otherwise change the offered flit.
  assign read_slot = offer_held_q ? offer_slot_q : free_slot;

  assign rp_out_np.valid = head_valid && head_read && settled && (offer_held_q || free_found);
  assign rp_out_np.flit.stamp = '0;
  assign rp_out_np.flit.addr = head.addr;
  assign rp_out_np.flit.tag = tag_t'(read_slot);
  assign rp_out_np.flit.byte_en = head.byte_en;
  assign rp_out_np.flit.data = '0;
  assign rp_out_np.flit.poison = 1'b0;
  assign rp_out_np.flit.error = 1'b0;
  assign read_fire = rp_out_np.valid && rp_out_np.ready;

  assign head_pop = write_fire || read_fire || other_fire;

  // DEVICE TAG TABLE
  slot_t lookup_slot;
  logic  lookup_in_range;

  assign lookup_slot          = lookup_tag[SlotW-1:0];
  assign lookup_in_range      = lookup_tag[TagW-1:SlotW] == '0;
  assign lookup_hit           = lookup_in_range && busy_q[lookup_slot];
  assign lookup_rmw           = rmw_q[lookup_slot];
  assign lookup_stale         = rmw_q[lookup_slot] && stale_q[lookup_slot];
  assign lookup_requester     = requester_q[lookup_slot];
  assign lookup_requester_tag = requester_tag_q[lookup_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q       <= '0;
      offer_held_q <= 1'b0;
    end else begin
      offer_held_q <= rp_out_np.valid && !rp_out_np.ready;
      if (release_valid && lookup_hit) begin
        busy_q[lookup_slot] <= 1'b0;
      end
      if (read_fire) begin
        busy_q[read_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    offer_slot_q <= read_slot;
    if (read_fire) begin
      rmw_q[read_slot]           <= is_rmw_node(head.src);
      requester_q[read_slot]     <= head.src;
      requester_tag_q[read_slot] <= head.tag;
    end
  end

  // STALE EXECUTOR READS
  // The executor settles every access before its epoch's Resume, so an
  // executor read still queued or outstanding in a cycle with stop low has
  // expired there. Its late completion must not pass held writes with debt in
  // a later stop, where no Unlock reports that debt. The queue keeps its
  // order, so the number of stale entries at its head is enough.
  logic [CountW-1:0] stale_queued_q;
  logic              head_stale;

  assign head_stale = stale_queued_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_queued_q <= '0;
    end else if (!stopped) begin
      stale_queued_q <= queue_count + CountW'(fb_tgt.valid && fb_tgt.ready) - CountW'(head_pop);
    end else if (head_pop && head_stale) begin
      stale_queued_q <= stale_queued_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      for (int i = 0; i < DeviceTags; i++) begin
        if (read_fire && read_slot == slot_t'(i)) begin
          stale_q[i] <= !stopped || head_stale;
        end else if (!stopped) begin
          stale_q[i] <= 1'b1;
        end
      end
    end
  end

  // QUEUED AND OUTSTANDING READS
  // A read taken from the fabric counts from then on, because its requester is
  // already waiting on it.
  logic [CountW-1:0] queued_reads_q;
  logic              arriving_read;
  logic              leaving_read;

  assign arriving_read = fb_tgt.valid && fb_tgt.ready && !is_rmw_node(
      fb_tgt.flit.src
  ) && (fb_tgt.flit.op inside {OpReadNoSnoop, OpReadShared});
  assign leaving_read = read_fire && !is_rmw_node(head.src);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_reads_q <= '0;
    end else begin
      queued_reads_q <= queued_reads_q + CountW'(arriving_read) - CountW'(leaving_read);
    end
  end

  assign device_reads_busy = (queued_reads_q != '0) || |(busy_q & ~rmw_q);

  // Queue levels are for the bound checker only
  logic unused;
  assign unused = ^{rsp_count};

endmodule
