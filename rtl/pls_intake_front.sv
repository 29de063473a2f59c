// Front end of the intake: request pick, classification and the tenant policy.
module pls_intake_front
  import pls_pkg::*;
  import pls_intake_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input tenant_policy_t [NumTenants-1:0] policy,

    pls_chan_if.rx            lock_req[NumClusters],  // fab_req_t from each cluster shim
    pls_intake_front_if.front front
);

  localparam int unsigned SpanW = 4;  // bytes past the first, up to 15

  // The data, byte enables and poison of a locked request are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic payload_t payload_of(fab_req_t request);
    payload_t payload;
    payload.attr    = request.attr;
    payload.attr_hi = request.attr_hi;
    payload.addr    = request.addr;
    payload.src     = request.src;
    payload.tag     = request.tag;
    payload.amo     = request.amo;
    payload.size    = request.size;
    payload.operand = request.operand;
    payload.compare = request.compare;
    payload.tenant  = request.tenant;
    payload.page_hi = request.page_hi;
    return payload;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // FLAT CHANNEL VIEWS
  cluster_mask_t                   req_valid;
  cluster_mask_t                   req_ready;
  fab_req_t      [NumClusters-1:0] req_flit;

  for (genvar c = 0; c < NumClusters; c++) begin : g_port
    assign req_valid[c]      = lock_req[c].valid;
    assign req_flit[c]       = lock_req[c].flit;
    assign lock_req[c].ready = req_ready[c];
  end

  // REQUEST PICK
  // The pick is registered and offered as ready in the next cycle, which the
  // source's held valid allows. A cluster whose entry is busy is left out, so
  // a second request waits at the port instead of overwriting the first.
  cluster_mask_t pick_request;
  cluster_mask_t pick_masked;
  cluster_mask_t pick_grant;
  cluster_mask_t pick_q;
  cluster_t      pick_cluster_q;
  cluster_mask_t rr_mask_q;  // clusters after the last winner
  cluster_mask_t accept;

  assign pick_request = req_valid & ~front.entry_busy & ~pick_q;
  assign pick_masked  = pick_request & rr_mask_q;
  assign pick_grant   = (|pick_masked) ? lowest_one(pick_masked) : lowest_one(pick_request);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_q         <= '0;
      pick_cluster_q <= '0;
      rr_mask_q      <= '0;
    end else begin
      pick_q <= pick_grant;
      if (|pick_request) begin
        pick_cluster_q <= index_of(pick_grant);
        for (int c = 0; c < NumClusters; c++) begin
          rr_mask_q[c] <= c > int'(index_of(pick_grant));
        end
      end
    end
  end

  assign req_ready = pick_q & {NumClusters{rst_n}};
  assign accept    = pick_q & req_valid;

  // PAYLOAD SELECT
  payload_t      [NumClusters-1:0] req_payload;
  cluster_mask_t                   req_locked;
  payload_t                        pick_payload;

  for (genvar c = 0; c < NumClusters; c++) begin : g_payload
    assign req_payload[c] = payload_of(req_flit[c]);
    assign req_locked[c]  = req_flit[c].op == OpLocked;
  end

  always_comb begin
    pick_payload = '0;
    for (int c = 0; c < NumClusters; c++) begin
      pick_payload |= req_payload[c] & {PayloadW{pick_q[c]}};
    end
  end

  // CLASSIFY STAGE REGISTER
  logic     s1_valid_q;
  cluster_t s1_cluster_q;
  logic     s1_locked_q;
  payload_t s1_payload_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= |accept;
    end
  end

  always_ff @(posedge clk) begin
    if (|pick_q) begin
      s1_cluster_q <= pick_cluster_q;
      s1_locked_q  <= |(req_locked & pick_q);
      s1_payload_q <= pick_payload;
    end
  end

  // CLASSIFICATION
  logic        [    SpanW-1:0] s1_span;
  logic        [PageOffsetW:0] s1_page_last;
  logic        [LineOffsetW:0] s1_line_last;
  logic                        s1_cross_page;
  logic                        s1_cross_line;
  logic                        s1_malformed;
  logic                        s1_not_lock;
  lock_class_e                 s1_class;
  policy_e                     s1_policy;
  logic                        s1_proceed;
  logic                        s1_count;
  rsp_status_e                 s1_status;

  always_comb begin
    unique case (s1_payload_q.size)
      Size2:   s1_span = SpanW'(1);
      Size4:   s1_span = SpanW'(3);
      Size8:   s1_span = SpanW'(7);
      Size16:  s1_span = SpanW'(15);
      default: s1_span = '0;
    endcase
  end

  assign s1_page_last = {1'b0, s1_payload_q.addr[PageOffsetW-1:0]} + (PageOffsetW + 1)'(s1_span);
  assign s1_line_last = {1'b0, s1_payload_q.addr[LineOffsetW-1:0]} + (LineOffsetW + 1)'(s1_span);
  assign s1_cross_page = s1_page_last[PageOffsetW];
  assign s1_cross_line = s1_line_last[LineOffsetW];

  // The second page's attribute is checked only when the lock crosses a page,
  // because attr_hi is not used otherwise.
  assign s1_malformed = !s1_locked_q || s1_payload_q.amo > AmoCas || s1_payload_q.size > Size16 ||
      s1_payload_q.attr > AttrMmio || (s1_cross_page && s1_payload_q.attr_hi > AttrMmio);
  assign s1_not_lock = !s1_cross_line && s1_payload_q.attr != AttrUncached &&
      s1_payload_q.attr != AttrMmio;

  always_comb begin
    if (s1_cross_page) begin
      s1_class = ClassSplitPage;
    end else if (s1_cross_line) begin
      s1_class = ClassSplitLine;
    end else begin
      s1_class = ClassUncached;
    end
  end

  assign s1_policy = policy[s1_payload_q.tenant][s1_class];

  // An unused policy encoding traps, so a bad table entry fails safe.
  always_comb begin
    s1_proceed = 1'b0;
    s1_count   = 1'b0;
    if (s1_malformed || s1_not_lock) begin
      s1_status = RspError;
    end else if (s1_policy == PolicyAllow) begin
      s1_status  = RspOk;
      s1_proceed = 1'b1;
    end else if (s1_policy == PolicyCount) begin
      s1_status  = RspOk;
      s1_proceed = 1'b1;
      s1_count   = 1'b1;
    end else begin
      s1_status = RspFaultTrap;
    end
  end

  // POLICY EVENTS
  logic    count_valid_q;
  logic    trap_valid_q;
  tenant_t policy_tenant_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
      trap_valid_q  <= 1'b0;
    end else begin
      count_valid_q <= s1_valid_q && s1_count;
      trap_valid_q  <= s1_valid_q && s1_status == RspFaultTrap;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      policy_tenant_q <= s1_payload_q.tenant;
    end
  end

  assign front.count_valid   = count_valid_q;
  assign front.trap_valid    = trap_valid_q;
  assign front.policy_tenant = policy_tenant_q;

  // CLASSIFIED REQUEST
  assign front.accept        = accept;
  assign front.s1_valid      = s1_valid_q;
  assign front.s1_cluster    = s1_cluster_q;
  assign front.s1_payload    = s1_payload_q;
  assign front.s1_class      = s1_class;
  assign front.s1_proceed    = s1_proceed;
  assign front.s1_status     = s1_status;

endmodule
