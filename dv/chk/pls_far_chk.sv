// Bound assertions for the far-atomics engine of one home slice.
module pls_far_chk
  import pls_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input node_t node,

    input logic     req_valid,
    input logic     req_ready,
    input fab_req_t req_flit,
    input logic     rsp_valid,
    input logic     rsp_ready,
    input fab_rsp_t rsp_flit,
    input logic     rd_valid,
    input logic     rd_ready,
    input far_rd_t  rd_flit,
    input logic     rdata_valid,
    input logic     rdata_ready,
    input logic     wb_valid,
    input logic     wb_ready,
    input far_wb_t  wb_flit,

    // Internal state
    input logic       [FarTrackers-1:0] open,
    input line_addr_t                   tags       [FarTrackers],
    input logic                         store_valid,
    input far_id_t                      store_entry,
    input logic                         chain_new,
    input line_addr_t                   chain_line,
    input logic                         step_valid,
    input far_id_t                      step_entry,
    input line_addr_t                   step_line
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
            (rsp_flit.result & ~pls_far_pkg::size_mask(expect_sz[rsp_key])) != '0;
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

  // COVERAGE
  c_poison :
  cover property (rsp_fire && rsp_flit.status == RspFaultPoison);

  c_reject :
  cover property (rsp_fire && rsp_flit.status == RspUnsupported);

  c_read_before_wb :
  cover property (chain_new && held.exists(chain_line) && held[chain_line] != 0);

endmodule

bind pls_far pls_far_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .node       (node),
    .req_valid  (far_req.valid),
    .req_ready  (far_req.ready),
    .req_flit   (far_req.flit),
    .rsp_valid  (far_rsp.valid),
    .rsp_ready  (far_rsp.ready),
    .rsp_flit   (far_rsp.flit),
    .rd_valid   (far_rd.valid),
    .rd_ready   (far_rd.ready),
    .rd_flit    (far_rd.flit),
    .rdata_valid(far_rdata.valid),
    .rdata_ready(far_rdata.ready),
    .wb_valid   (far_wb.valid),
    .wb_ready   (far_wb.ready),
    .wb_flit    (far_wb.flit),
    .open       (u_track.open_q),
    .tags       (u_track.tag_q),
    .store_valid(chain.store_valid),
    .store_entry(chain.store_entry),
    .chain_new  (rd_push.valid),
    .chain_line (rd_push.flit.line),
    .step_valid (chain.step_valid),
    .step_entry (chain.step_entry),
    .step_line  (chain.step_line)
);
