// Execute pipeline of one far-atomics engine, from line data to result and write-back.
module pls_far_exec
  import pls_pkg::*;
  import pls_far_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input node_t node,

    pls_chan_if.rx far_rdata,    // far_rdata_t
    pls_chan_if.tx result_push,  // fab_rsp_t
    pls_chan_if.tx wb_push,      // far_wb_t

    pls_far_if.exec chain
);

  localparam int unsigned ReadBufDepth = 2;
  localparam int unsigned ReadCountW = $clog2(ReadBufDepth + 1);
  localparam int unsigned HeadWaitLimit = 8;
  localparam int unsigned HeadWaitW = $clog2(HeadWaitLimit + 1);

  typedef logic [ReadCountW-1:0] read_count_t;
  typedef logic [HeadWaitW-1:0] head_wait_t;
  typedef logic [$bits(far_payload_t)-1:0] payload_bits_t;

  // ALU stage register
  typedef struct packed {
    far_id_t      entry;
    line_addr_t   line_addr;
    line_t        line;
    logic         poison;
    operand_t     old_value;
    line_be_t     be;
    far_payload_t payload;
  } alu_stage_t;

  // Merge stage register
  typedef struct packed {
    line_addr_t line_addr;
    line_t      line;
    operand_t   lane_value;
    line_be_t   be;          // cleared for a failed compare-and-swap or poison
    logic       poison;
    logic       write_back;  // last atomic of its chain
  } merge_stage_t;

  logic          stall;

  // READ DATA BUFFER
  far_rdata_t    read_buf_q         [ReadBufDepth];
  read_count_t   read_count_q;
  logic          read_first_q;
  logic          read_last_q;
  logic          read_push;
  logic          read_pop;
  logic          head_pending;
  logic          head_slot;
  logic          head_ready;
  head_wait_t    head_wait_q;

  // SELECT
  logic          forward;
  logic          issue_head;
  logic          bypass;
  logic          payload_read_en;
  far_id_t       payload_read_entry;
  payload_bits_t payload_read;

  // FORWARDING STAGE
  logic          f_valid_q;
  logic          f_head_q;
  logic          f_bypass_q;
  line_addr_t    f_line_addr_q;
  far_id_t       f_entry_q;
  far_payload_t  bypass_q;
  far_payload_t  f_payload;
  line_t         f_line;
  logic          f_poison;

  // ALU STAGE
  logic          a_valid_q;
  alu_stage_t    a_q;
  operand_t      alu_new;
  logic          alu_write;

  // MERGE STAGE
  logic          m_valid_q;
  merge_stage_t  m_q;
  logic          m_wb_done_q;
  line_t         merged;

  // The whole pipeline moves together, so a line in flight is never parked.
  // Both output queues report room from their own count register.
  assign stall            = !result_push.ready || !wb_push.ready;

  // READ DATA BUFFER
  // The head whose data sits in the forwarding stage is still the buffer's
  // first entry, so the next head to select is the entry after it.
  assign head_pending     = f_valid_q && f_head_q;
  assign read_pop         = head_pending && !stall;
  assign far_rdata.ready  = rst_n && (read_count_q != read_count_t'(ReadBufDepth) || read_pop);
  assign read_push        = far_rdata.valid && far_rdata.ready;
  assign head_slot        = read_first_q ^ head_pending;
  assign head_ready       = read_count_q > read_count_t'(head_pending);
  assign chain.head_entry = read_buf_q[head_slot].id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_count_q <= '0;
      read_first_q <= 1'b0;
      read_last_q  <= 1'b0;
    end else begin
      read_count_q <= read_count_q + read_count_t'(read_push) - read_count_t'(read_pop);
      if (read_push) begin
        read_last_q <= !read_last_q;
      end
      if (read_pop) begin
        read_first_q <= !read_first_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_push) begin
      read_buf_q[read_last_q] <= far_rdata.flit;
    end
  end

  // SELECT
  // A forward to the next atomic of a chain has the slot, because its line
  // exists only in the merge stage of the next cycle. A head takes every
  // other slot.
  assign chain.step_valid   = a_valid_q && !stall;
  assign chain.step_entry   = a_q.entry;
  assign chain.step_line    = a_q.line_addr;

  assign forward            = chain.step_valid && chain.step_forward;
  assign issue_head         = !stall && !forward && head_ready;
  assign bypass             = forward && chain.step_link;
  assign payload_read_en    = (forward && !chain.step_link) || issue_head;
  assign payload_read_entry = forward ? chain.step_next : chain.head_entry;

  // A stream of joins on two lines can keep every slot busy with forwards.
  // After a head has waited this long the tracker holds new arrivals until
  // the head is selected.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_wait_q <= '0;
    end else if (!head_ready || issue_head) begin
      head_wait_q <= '0;
    end else if (!stall && head_wait_q != head_wait_t'(HeadWaitLimit)) begin
      head_wait_q <= head_wait_q + 1'b1;
    end
  end

  assign chain.hold = head_wait_q == head_wait_t'(HeadWaitLimit);

  // PAYLOAD ARRAY
  pls_ram_1r1w #(
      .WIDTH($bits(far_payload_t)),
      .DEPTH(FarTrackers)
  ) u_payload (
      .clk       (clk),
      .write_en  (chain.store_valid),
      .write_addr(chain.store_entry),
      .write_data(chain.store_payload),
      .read_en   (payload_read_en),
      .read_addr (payload_read_entry),
      .read_data (payload_read)
  );

  // FORWARDING STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f_valid_q <= 1'b0;
      f_head_q  <= 1'b0;
    end else if (!stall) begin
      f_valid_q <= forward || issue_head;
      f_head_q  <= issue_head;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      f_bypass_q    <= bypass;
      f_entry_q     <= payload_read_entry;
      f_line_addr_q <= forward ? a_q.line_addr : chain.head_line;
    end
    if (bypass) begin
      bypass_q <= chain.link_payload;
    end
  end

  assign f_payload = f_bypass_q ? bypass_q : far_payload_t'(payload_read);
  assign f_line    = f_head_q ? read_buf_q[read_first_q].data : merged;
  assign f_poison  = f_head_q ? read_buf_q[read_first_q].poison : m_q.poison;

  // ALU STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else if (!stall) begin
      a_valid_q <= f_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      a_q.entry     <= f_entry_q;
      a_q.line_addr <= f_line_addr_q;
      a_q.line      <= f_line;
      a_q.poison    <= f_poison;
      a_q.old_value <= line_extract(f_line, f_payload.offset, f_payload.size);
      a_q.be        <= operand_line_be(f_payload.offset, f_payload.size);
      a_q.payload   <= f_payload;
    end
  end

  pls_alu u_alu (
      .op       (a_q.payload.amo),
      .size     (a_q.payload.size),
      .old_value(a_q.old_value),
      .operand  (a_q.payload.operand),
      .compare  (a_q.payload.compare),
      .new_value(alu_new),
      .write    (alu_write)
  );

  // RESULT
  assign result_push.valid       = chain.step_valid;
  assign result_push.flit.dst    = a_q.payload.src;
  assign result_push.flit.src    = node;
  assign result_push.flit.tag    = a_q.payload.tag;
  assign result_push.flit.status = a_q.poison ? RspFaultPoison : RspOk;
  assign result_push.flit.result = a_q.poison ? '0 : a_q.old_value;

  // MERGE STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
    end else if (!stall) begin
      m_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      m_q.line_addr  <= a_q.line_addr;
      m_q.line       <= a_q.line;
      m_q.lane_value <= lane_repeat(alu_new, a_q.payload.size);
      m_q.be         <= (alu_write && !a_q.poison) ? a_q.be : '0;
      m_q.poison     <= a_q.poison;
      m_q.write_back <= !chain.step_forward;
    end
  end

  assign merged              = line_merge(m_q.line, m_q.lane_value, m_q.be);

  // WRITE-BACK
  // A write-back is queued even while the pipeline stands still behind a full
  // result queue, so a waiting access at the home does not depend on the
  // response channel.
  assign wb_push.valid       = m_valid_q && m_q.write_back && !m_wb_done_q;
  assign wb_push.flit.line   = m_q.line_addr;
  assign wb_push.flit.data   = merged;
  assign wb_push.flit.poison = m_q.poison;

  always_ff @(posedge clk) begin
    if (!rst_n || !stall) begin
      m_wb_done_q <= 1'b0;
    end else if (wb_push.valid && wb_push.ready) begin
      m_wb_done_q <= 1'b1;
    end
  end

endmodule
