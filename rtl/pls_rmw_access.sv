// Fabric access engine of the executor: requests, tags, completions and the MMIO access timer.
module pls_rmw_access
  import pls_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input socket_t socket_id,
    input timer_t  access_timeout,

    pls_rmw_access_if.engine access,

    // FABRIC REQUESTER PORT
    pls_chan_if.tx fb_req,  // fab_req_t
    pls_chan_if.rx fb_rsp,  // fab_rsp_t
    pls_chan_if.rx fb_din   // fab_data_t
);

  // ACCESS TAGS
  // A tag is the operation's generation followed by the access kind and the
  // line of the pair, so every access of one operation has its own tag.
  localparam int unsigned SlotW = 3;
  localparam int unsigned NumSlots = 1 << SlotW;
  localparam int unsigned GenW = TagW - SlotW;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [GenW-1:0] gen_t;

  function automatic slot_t slot_of(access_e kind, logic line);
    return {kind, line};
  endfunction

  // Every request carries the address of the operand's first byte in its line
  function automatic fab_req_t make_req(access_e kind, mem_attr_e attr, paddr_t addr,
                                        line_be_t operand_be, line_t data, tag_t tag, node_t src,
                                        tenant_t tenant);
    fab_req_t req;
    logic cacheable;
    cacheable = attr == AttrWriteBack;
    req = '0;
    req.attr = attr;
    req.attr_hi = attr;
    req.addr = addr;
    req.src = src;
    req.tag = tag;
    req.tenant = tenant;
    unique case (kind)
      AccRead: begin
        req.op = cacheable ? OpReadUnique : OpReadNoSnoop;
        req.byte_en = cacheable ? '1 : operand_be;
      end
      AccWrite: begin
        req.op = cacheable ? OpWriteUnique : OpWriteNoSnoop;
        req.byte_en = operand_be;
        req.data = data;
      end
      AccConfirm: begin
        req.op = OpReadNoSnoop;
        req.byte_en = '0;
      end
      default: begin
        req.op = OpWriteUnique;
        req.byte_en = '1;
        req.poison = 1'b1;
      end
    endcase
    return req;
  endfunction

  // STATE
  gen_t                    gen_q;
  logic     [NumSlots-1:0] outstanding_q;
  logic     [NumSlots-1:0] outstanding_d;
  logic                    req_valid_q;
  fab_req_t                req_q;
  logic     [         1:0] stray_q;
  operand_t                old_q;
  logic                    timed_q;  // an MMIO access is being timed
  slot_t                   timed_slot_q;
  timer_t                  access_count_q;
  logic                    expire_now;

  node_t                   own_node;
  assign own_node = node_of(socket_id, AgentRmw);

  // COMPLETIONS
  // Anything whose tag is not outstanding in the current generation is a
  // completion of an access from before a reset, and is only reported.
  slot_t rsp_slot;
  slot_t din_slot;
  logic rsp_hit;
  logic din_hit;
  logic rsp_stray;
  logic din_stray;
  logic [NumSlots-1:0] done_vec;
  logic [AccPoison-1:0][1:0] done_kind;  // done_vec by access kind and line
  logic din_read;

  // Completions are matched by tag alone, and routing fields are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  fab_rsp_t rsp_flit;
  fab_data_t din_flit;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_flit = fb_rsp.flit;
  assign din_flit = fb_din.flit;
  assign fb_rsp.ready = rst_n;
  assign fb_din.ready = rst_n;

  assign rsp_slot = rsp_flit.tag[SlotW-1:0];
  assign din_slot = din_flit.tag[SlotW-1:0];
  assign rsp_hit = fb_rsp.valid && fb_rsp.ready && rsp_flit.tag[TagW-1:SlotW] == gen_q &&
      outstanding_q[rsp_slot];
  assign din_hit = fb_din.valid && fb_din.ready && din_flit.tag[TagW-1:SlotW] == gen_q &&
      outstanding_q[din_slot];
  assign rsp_stray = fb_rsp.valid && fb_rsp.ready && !rsp_hit;
  assign din_stray = fb_din.valid && fb_din.ready && !din_hit;
  assign din_read = din_hit && din_slot[SlotW-1:1] == AccRead;

  always_comb begin
    done_vec = '0;
    if (rsp_hit) begin
      done_vec[rsp_slot] = 1'b1;
    end
    if (din_hit) begin
      done_vec[din_slot] = 1'b1;
    end
  end

  // Poison write completions only clear the outstanding set
  assign done_kind = done_vec[2*AccPoison-1:0];

  assign access.read_done = done_kind[AccRead];
  assign access.write_done = done_kind[AccWrite];
  assign access.confirm_done = done_kind[AccConfirm];

  // A read answered without data is handled as a poisoned read
  assign access.read_poison = (din_read && din_flit.poison) ||
      (rsp_hit && rsp_slot[SlotW-1:1] == AccRead);
  assign access.debt = din_hit && din_flit.debt;

  // OLD VALUE
  operand_t read_part;
  operand_t read_lanes;
  line_t write_line0;
  line_t write_line1;

  pls_rmw_lanes u_lanes (
      .offset     (access.line_addr[0][LineOffsetW-1:0]),
      .from_line1 (din_slot[0]),
      .read_line  (din_flit.data),
      .read_part  (read_part),
      .read_lanes (read_lanes),
      .new_value  (access.new_value),
      .write_line0(write_line0),
      .write_line1(write_line1)
  );

  always_ff @(posedge clk) begin
    if (access.start) begin
      old_q <= '0;
    end else if (din_read) begin
      old_q <= (old_q & ~read_lanes) | (read_part & read_lanes);
    end
  end

  assign access.old_value = old_q;

  // REQUEST REGISTER
  fab_req_t load_req;
  fab_req_t first_req;
  tag_t start_tag;
  tag_t load_tag;

  assign start_tag = {gen_q + gen_t'(1), slot_of(AccRead, access.start_line)};
  assign load_tag = {gen_q, slot_of(access.load_kind, access.load_line)};
  assign first_req = make_req(
      AccRead,
      access.start_attr,
      access.start_addr,
      access.start_be,
      '0,
      start_tag,
      own_node,
      access.start_tenant
  );
  assign load_req = make_req(
      access.load_kind,
      access.attr[access.load_line],
      access.line_addr[access.load_line],
      access.byte_en[access.load_line],
      access.load_line ? write_line1 : write_line0,
      load_tag,
      own_node,
      access.tenant
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (access.start_issue) begin
      req_valid_q <= 1'b1;
    end else if (access.load) begin
      req_valid_q <= 1'b1;
    end else if (fb_req.ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (access.start) begin
      req_q <= first_req;
    end else if (access.load) begin
      req_q <= load_req;
    end
  end

  assign fb_req.valid = req_valid_q;
  assign fb_req.flit = req_q;

  assign access.req_free = !req_valid_q || fb_req.ready;
  assign access.quiet = outstanding_q == '0 && !req_valid_q;

  // OUTSTANDING ACCESSES
  always_comb begin
    outstanding_d = outstanding_q & ~done_vec;
    if (expire_now) begin
      outstanding_d[timed_slot_q] = 1'b0;
    end
    if (req_valid_q && fb_req.ready) begin
      outstanding_d[req_q.tag[SlotW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_q <= '0;
      outstanding_q <= '0;
      stray_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
      stray_q <= {din_stray, rsp_stray};
      if (access.start) begin
        gen_q <= gen_q + gen_t'(1);
      end
    end
  end

  assign access.stray = stray_q;

  // ACCESS TIMER
  // At most one MMIO access is outstanding at a time, so one timer covers
  // them. An expired access is dropped from the outstanding set, and its
  // late completion is stray. The register keeps any value, and the master's
  // abort-ack and init floors count on no access lasting past the maximum.
  logic   issue_fire;
  logic   expired_pulse_q;
  paddr_t expired_addr_q;
  timer_t access_limit;

  assign access_limit = access_timeout > timer_t'(AccessLimitMax) ?
      timer_t'(AccessLimitMax) : access_timeout;

  assign issue_fire = req_valid_q && fb_req.ready;
  assign expire_now = timed_q && outstanding_q[timed_slot_q] && !done_vec[timed_slot_q] &&
      access_count_q >= access_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timed_q <= 1'b0;
      access_count_q <= '0;
    end else if (issue_fire && req_q.attr == AttrMmio) begin
      timed_q <= 1'b1;
      access_count_q <= timer_t'(1);
    end else if (timed_q && !outstanding_q[timed_slot_q]) begin
      timed_q <= 1'b0;
    end else if (timed_q && access_count_q != '1) begin
      access_count_q <= access_count_q + timer_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire && req_q.attr == AttrMmio) begin
      timed_slot_q <= req_q.tag[SlotW-1:0];
    end
  end

  always_comb begin
    access.read_expired = '0;
    if (expire_now && timed_slot_q[SlotW-1:1] == AccRead) begin
      access.read_expired[timed_slot_q[0]] = 1'b1;
    end
  end

  assign access.expire = expire_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expired_pulse_q <= 1'b0;
    end else begin
      expired_pulse_q <= expire_now;
    end
  end

  always_ff @(posedge clk) begin
    if (expire_now) begin
      expired_addr_q <= access.line_addr[timed_slot_q[0]];
    end
  end

  assign access.expired_valid = expired_pulse_q;
  assign access.expired_addr  = expired_addr_q;

  // COMMIT DEADLINE
  // An access loaded in cycle c is offered in c + 1, so commit_open in c
  // means c + 1 lies fewer than the hold limit of cycles after the Grant's
  // delivery. The limit is registered and clamped before the countdown
  // starts, two cycles after the delivery. No operation can start that early.
  localparam int unsigned DeadlineW = $clog2(HoldLimitMax + 1);
  localparam int unsigned DeadlineLead = 3;  // delivery to the first offer the countdown covers

  typedef logic [DeadlineW-1:0] deadline_t;

  logic      grant_q;
  timer_t    grant_limit_q;
  deadline_t hold_limit;
  deadline_t deadline_left_q;
  logic      commit_open_q;

  assign hold_limit = grant_limit_q > timer_t'(HoldLimitMax) ?
      deadline_t'(HoldLimitMax) : deadline_t'(grant_limit_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= 1'b0;
    end else begin
      grant_q <= access.grant_load;
    end
  end

  always_ff @(posedge clk) begin
    if (access.grant_load) begin
      grant_limit_q <= access.grant_limit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deadline_left_q <= '0;
      commit_open_q   <= 1'b0;
    end else if (access.grant_load) begin
      commit_open_q <= 1'b0;
    end else if (grant_q) begin
      deadline_left_q <= hold_limit > deadline_t'(DeadlineLead) ?
          hold_limit - deadline_t'(DeadlineLead) : '0;
      commit_open_q <= hold_limit > deadline_t'(DeadlineLead);
    end else if (deadline_left_q != '0) begin
      deadline_left_q <= deadline_left_q - deadline_t'(1);
      commit_open_q   <= deadline_left_q > deadline_t'(1);
    end else begin
      commit_open_q <= 1'b0;
    end
  end

  assign access.commit_open = commit_open_q;

endmodule
