// Locked read-modify-write executor on one or two lines.
module pls_rmw
  import pls_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input socket_t socket_id,
    input socket_t master_socket,
    input timer_t  access_timeout,

    pls_exec_if.rmw        exec,
    pls_msg_rx_if.consumer msg_rx,  // Abort, Resume, Init
    pls_chan_if.tx         msg_tx,  // msg_tx_t, Unlock
    pls_holder_if.rmw      holder,
    pls_event_if.rmw       events,

    // FABRIC REQUESTER PORT
    pls_chan_if.tx fb_req,  // fab_req_t
    pls_chan_if.rx fb_rsp,  // fab_rsp_t
    pls_chan_if.rx fb_din   // fab_data_t
);

  // STATES
  typedef enum logic [2:0] {
    StIdle   = 3'd0,
    StRead   = 3'd1,  // reads issued, waiting for data
    StAlu    = 3'd2,
    StIssue  = 3'd3,  // decide whether and where to write
    StWrite  = 3'd4,  // one line write, and its confirming read, in flight
    StPoison = 3'd5,  // split write torn by an abort
    StUnlock = 3'd6,
    StResult = 3'd7   // outcome to the intake, held for Resume on a debt
  } state_e;

  function automatic logic [OperandBytes-1:0] size_bytes(amo_size_e size);
    unique case (size)
      Size1:   return 16'h0001;
      Size2:   return 16'h0003;
      Size4:   return 16'h000f;
      Size8:   return 16'h00ff;
      default: return 16'hffff;
    endcase
  endfunction

  function automatic operand_t size_mask(amo_size_e size);
    logic [OperandBytes-1:0] bytes;
    operand_t mask;
    bytes = size_bytes(size);
    for (int unsigned i = 0; i < OperandBytes; i++) begin
      mask[8*i+:8] = {8{bytes[i]}};
    end
    return mask;
  endfunction

  // STATE
  state_e state_q;
  state_e state_d;
  logic op_seen_q;  // an operation was started since reset
  logic read_todo_q;  // the second read of a pair is still to be issued
  logic todo_line_q;
  logic todo_gated_q;  // an MMIO read, issued only after the other line's read returned clean
  logic committed_q;  // an MMIO read was issued, so an Abort no longer cancels
  logic commit_passed_q;  // the commit access, MMIO read or first write, was loaded
  logic expired_q;  // an MMIO access expired
  logic [1:0] read_wait_q;
  logic [1:0] read_wait_d;
  logic second_q;  // the write in flight is the second of a pair
  logic [1:0] poison_todo_q;
  logic poison_q;
  logic debt_q;
  logic write_q;
  logic unlock_sent_q;
  rsp_status_e status_q;

  // Operation, loaded at start
  cluster_t cluster_q;
  epoch_t epoch_q;
  lock_class_e lclass_q;
  tenant_t tenant_q;
  amo_op_e amo_q;
  amo_size_e size_q;
  operand_t operand_q;
  operand_t compare_q;
  paddr_t addr_q;
  line_addr_t line1_q;
  mem_attr_e [1:0] attr_q;
  line_be_t [1:0] be_q;
  logic two_lines_q;
  logic first1_q;  // line 1 has the lower address and is written first

  // Data path
  operand_t new_q;
  operand_t result_q;

  // Abort and release
  logic abort_pending_q;
  logic ack_owed_q;
  logic init_seen_q;
  logic resume_seen_q;
  logic early_abort_q;  // Abort answered before its operation arrived
  logic orphan_q;  // master restarted since the last Resume
  logic init_committed_q;
  logic init_debt_q;
  epoch_t early_epoch_q;
  logic imm_owed_q;  // Abort answered at once, waiting for the pulse slot
  epoch_t imm_epoch_q;
  logic imm_committed_q;
  logic abort_done_q;
  epoch_t abort_epoch_q;
  logic abort_committed_q;
  logic abort_debt_q;
  logic torn_valid_q;

  // MASTER MESSAGES
  // Only the type and epoch of a master message matter here
  /* verilator lint_off UNUSEDSIGNAL */
  lock_msg_t master_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic abort_in;
  logic resume_in;
  logic init_in;
  logic stop_in;
  logic grant_in;
  logic active;
  logic abort_hits_op;
  logic abort_now;

  assign master_msg = msg_rx.msg[master_socket];
  assign abort_in = msg_rx.valid[master_socket] && master_msg.mtype == MsgAbort;
  assign resume_in = msg_rx.valid[master_socket] && master_msg.mtype == MsgResume;
  assign init_in = msg_rx.valid[master_socket] && master_msg.mtype == MsgInit;
  assign stop_in = msg_rx.valid[master_socket] && master_msg.mtype == MsgStopReq;
  assign grant_in = msg_rx.valid[master_socket] && master_msg.mtype == MsgGrant &&
      master_msg.requester[RequesterW-1-:SocketW] == socket_id;
  assign active = state_q != StIdle;
  assign abort_hits_op = abort_in && active && master_msg.epoch == epoch_q;
  assign abort_now = abort_in && !abort_hits_op;

  // START
  // The core's source, tag and opcode stay with the intake
  /* verilator lint_off UNUSEDSIGNAL */
  fab_req_t start_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic start_fire;
  logic start_aborted;
  logic start_timed;  // the start falls in the deadline window of its own Grant
  logic [OperandBytes-1:0] start_bytes;
  logic [LineBytes+OperandBytes-1:0] start_be;
  logic start_two_lines;
  mem_attr_e start_attr1;
  line_addr_t start_line1;

  assign start_req = exec.start_op.req;
  assign exec.start_ready = rst_n && state_q == StIdle;
  assign start_fire = exec.start_valid && exec.start_ready;

  // An Abort of the operation's epoch that was answered before the
  // operation arrived turns the start into an abort fault.
  // A start offered after the master's Init belongs to a Grant of the master
  // that was lost, so it is refused the same way until the next Resume.
  // A start whose deadline has already passed ends the same way.
  assign start_aborted = (early_abort_q && early_epoch_q == exec.start_op.epoch) ||
      (abort_in && master_msg.epoch == exec.start_op.epoch) || orphan_q || init_in ||
      !start_timed;

  assign start_bytes = size_bytes(start_req.size);
  assign start_be = {{LineBytes{1'b0}}, start_bytes} << start_req.addr[LineOffsetW-1:0];
  assign start_two_lines = |start_be[LineBytes+:OperandBytes];
  assign start_attr1 = exec.start_op.lclass == ClassSplitPage ? start_req.attr_hi : start_req.attr;
  assign start_line1 = exec.start_op.lclass == ClassSplitPage ?
      {start_req.page_hi, {(PageOffsetW - LineOffsetW) {1'b0}}} :
      start_req.addr[PaW-1:LineOffsetW] + line_addr_t'(1);

  // READ ORDER
  // The MMIO read is the commit point, so a pair reads its other line first
  // and issues the MMIO read only once that data is known to be clean.
  logic start_mmio0;
  logic start_mmio1;
  logic start_first;  // line read first
  logic start_gated;
  logic start_commit;

  assign start_mmio0  = start_req.attr == AttrMmio;
  assign start_mmio1  = start_attr1 == AttrMmio;
  assign start_first  = start_two_lines && start_mmio0 && !start_mmio1;
  assign start_gated  = start_two_lines && (start_first ? start_mmio0 : start_mmio1);
  assign start_commit = start_first ? start_mmio1 : start_mmio0;

  always_ff @(posedge clk) begin
    if (start_fire) begin
      cluster_q <= exec.start_op.cluster;
      epoch_q <= exec.start_op.epoch;
      lclass_q <= exec.start_op.lclass;
      tenant_q <= start_req.tenant;
      amo_q <= start_req.amo;
      size_q <= start_req.size;
      operand_q <= start_req.operand;
      compare_q <= start_req.compare;
      addr_q <= start_req.addr;
      line1_q <= start_line1;
      attr_q <= {start_attr1, start_req.attr};
      be_q <= {line_be_t'(start_be[LineBytes+:OperandBytes]), start_be[LineBytes-1:0]};
      two_lines_q <= start_two_lines;
    end
  end

  always_ff @(posedge clk) begin
    first1_q <= line1_q < addr_q[PaW-1:LineOffsetW];
  end

  // PER-LINE VIEWS
  paddr_t [1:0] line_addr;
  logic   [1:0] cacheable;
  logic   [1:0] mmio;

  assign line_addr = {{line1_q, {LineOffsetW{1'b0}}}, addr_q};
  for (genvar l = 0; l < 2; l++) begin : g_line
    assign cacheable[l] = attr_q[l] == AttrWriteBack;
    assign mmio[l] = attr_q[l] == AttrMmio;
  end

  // ACCESS ENGINE
  pls_rmw_access_if access ();

  pls_rmw_access u_access (
      .clk           (clk),
      .rst_n         (rst_n),
      .socket_id     (socket_id),
      .access_timeout(access_timeout),
      .access        (access),
      .fb_req        (fb_req),
      .fb_rsp        (fb_rsp),
      .fb_din        (fb_din)
  );

  assign access.start = start_fire;
  assign access.start_issue = start_fire && !start_aborted;
  assign access.start_line = start_first;
  assign access.start_attr = start_first ? start_attr1 : start_req.attr;
  assign access.start_addr = start_first ? {start_line1, {LineOffsetW{1'b0}}} : start_req.addr;
  assign access.start_be = start_first ? line_be_t'(start_be[LineBytes+:OperandBytes]) :
      start_be[LineBytes-1:0];
  assign access.start_tenant = start_req.tenant;
  assign access.grant_load = grant_in;
  assign access.grant_limit = msg_hold_limit(master_msg);

  assign access.line_addr = line_addr;
  assign access.attr = attr_q;
  assign access.byte_en = be_q;
  assign access.tenant = tenant_q;
  assign access.new_value = new_q;

  // COMMIT DEADLINE
  // The window belongs to the latest Grant. An operation of another epoch, or
  // one running when a later Grant arrives, never finds it open.
  epoch_t grant_epoch_q;
  logic   deadline_own_q;
  logic   commit_ok;

  always_ff @(posedge clk) begin
    if (grant_in) begin
      grant_epoch_q <= master_msg.epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deadline_own_q <= 1'b0;
    end else if (grant_in) begin
      deadline_own_q <= 1'b0;
    end else if (start_fire) begin
      deadline_own_q <= start_timed;
    end
  end

  assign start_timed = access.commit_open && grant_epoch_q == exec.start_op.epoch;
  assign commit_ok   = access.commit_open && deadline_own_q;

  // ALU STAGE
  operand_t alu_new;
  logic alu_write;

  pls_alu u_alu (
      .op       (amo_q),
      .size     (size_q),
      .old_value(access.old_value),
      .operand  (operand_q),
      .compare  (compare_q),
      .new_value(alu_new),
      .write    (alu_write)
  );

  always_ff @(posedge clk) begin
    if (state_q == StAlu) begin
      new_q <= alu_new;
      result_q <= access.old_value & size_mask(size_q);
    end
  end

  // SEQUENCE
  logic load;
  access_e load_kind;
  logic load_line;
  logic cur_line;
  logic line_done;
  logic read_todo_d;
  logic abort_stop;
  logic deadline_stop;
  logic halt;
  logic first_clean;
  logic skip_read;
  logic issue_read;
  logic [1:0] read_cleared;
  logic second_d;
  logic [1:0] poison_todo_d;
  logic unlock_fire;
  logic release_ok;
  logic done_fire;
  logic go_result;
  rsp_status_e result_status;
  logic torn_now;
  logic settled;

  assign cur_line = two_lines_q && (first1_q ^ second_q);
  assign line_done = (access.write_done[cur_line] && !mmio[cur_line]) ||
      access.confirm_done[cur_line];
  assign abort_stop = abort_pending_q && !committed_q;

  // A missed deadline ends the operation as an Abort would at that point
  assign deadline_stop = !commit_passed_q && !commit_ok;
  assign halt = abort_stop || deadline_stop;

  // A gated read is dropped when the first read came back poisoned or expired
  assign first_clean = !read_wait_q[!todo_line_q];
  assign skip_read = state_q == StRead && read_todo_q && todo_gated_q && !halt &&
      first_clean && (poison_q || expired_q);
  assign issue_read = state_q == StRead && read_todo_q && access.req_free && !halt &&
      (!todo_gated_q || first_clean) && !skip_read;

  always_comb begin
    read_cleared = access.read_done | access.read_expired;
    if (skip_read) begin
      read_cleared[todo_line_q] = 1'b1;
    end
  end

  assign read_wait_d = read_wait_q & ~read_cleared;
  assign unlock_fire = msg_tx.valid && msg_tx.ready;
  assign release_ok  = (!debt_q && !(init_seen_q && commit_passed_q)) || resume_seen_q;
  assign done_fire   = exec.done_valid && exec.done_ready;

  always_comb begin
    state_d = state_q;
    load = 1'b0;
    load_kind = AccRead;
    load_line = 1'b0;
    read_todo_d = read_todo_q;
    second_d = second_q;
    poison_todo_d = poison_todo_q;
    go_result = 1'b0;
    result_status = status_q;
    torn_now = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (start_fire) begin
          state_d = start_aborted ? StResult : StRead;
          read_todo_d = start_two_lines && !start_aborted;
          second_d = 1'b0;
          result_status = start_aborted ? RspFaultAbort : RspOk;
        end
      end

      // Reads without an MMIO line are issued back to back. An Abort before
      // the commit stops the second one and lets the issued ones complete.
      StRead: begin
        if (issue_read) begin
          load = 1'b1;
          load_kind = AccRead;
          load_line = todo_line_q;
          read_todo_d = 1'b0;
        end
        if (skip_read) begin
          read_todo_d = 1'b0;
        end
        if (halt) begin
          if (access.quiet) begin
            go_result = 1'b1;
            result_status = RspFaultAbort;
          end
        end else if (read_wait_d == '0 && !read_todo_q) begin
          state_d = StAlu;
        end
      end

      StAlu: state_d = StIssue;

      StIssue: begin
        if (halt) begin
          go_result = 1'b1;
          result_status = RspFaultAbort;
        end else if (expired_q) begin
          state_d = StUnlock;
          result_status = RspError;
        end else if (poison_q) begin
          state_d = StUnlock;
          result_status = RspFaultPoison;
        end else if (!write_q) begin
          state_d = StUnlock;
        end else begin
          load = 1'b1;
          load_kind = AccWrite;
          load_line = cur_line;
          state_d = StWrite;
        end
      end

      // The second line is written only after the first has completed, so an
      // Abort between them leaves exactly one line written.
      StWrite: begin
        if (access.expire) begin
          state_d = StUnlock;
          result_status = RspError;
        end
        if (access.write_done[cur_line] && mmio[cur_line]) begin
          load = 1'b1;
          load_kind = AccConfirm;
          load_line = cur_line;
        end
        if (line_done) begin
          if (two_lines_q && !second_q) begin
            if (abort_stop) begin
              state_d = StPoison;
              poison_todo_d = {cacheable[1], cacheable[0]};
            end else begin
              load = 1'b1;
              load_kind = AccWrite;
              load_line = !cur_line;
              second_d = 1'b1;
            end
          end else begin
            state_d = StUnlock;
          end
        end
      end

      StPoison: begin
        if (poison_todo_q != '0 && access.req_free) begin
          load = 1'b1;
          load_kind = AccPoison;
          load_line = !poison_todo_q[0];
          poison_todo_d[load_line] = 1'b0;
        end
        if (poison_todo_q == '0 && access.quiet) begin
          go_result = 1'b1;
          result_status = RspFaultPoison;
          torn_now = 1'b1;
        end
      end

      StUnlock: begin
        if (unlock_fire || init_seen_q) begin
          state_d = StResult;
        end
      end

      StResult: begin
        if (done_fire) begin
          state_d = StIdle;
        end
      end

      default: state_d = StIdle;
    endcase

    if (go_result) begin
      state_d = StResult;
    end
  end

  assign access.load = load;
  assign access.load_kind = load_kind;
  assign access.load_line = load_line;

  // CONTROL REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= StIdle;
      op_seen_q <= 1'b0;
      read_todo_q <= 1'b0;
      todo_line_q <= 1'b0;
      todo_gated_q <= 1'b0;
      committed_q <= 1'b0;
      commit_passed_q <= 1'b0;
      expired_q <= 1'b0;
      read_wait_q <= '0;
      second_q <= 1'b0;
      poison_todo_q <= '0;
      poison_q <= 1'b0;
      debt_q <= 1'b0;
      write_q <= 1'b0;
      unlock_sent_q <= 1'b0;
      status_q <= RspOk;
    end else begin
      state_q <= state_d;
      read_todo_q <= read_todo_d;
      second_q <= second_d;
      poison_todo_q <= poison_todo_d;
      status_q <= result_status;

      if (start_fire) begin
        op_seen_q <= 1'b1;
        read_wait_q <= start_aborted ? 2'b00 : {start_two_lines, 1'b1};
        poison_q <= 1'b0;
        debt_q <= 1'b0;
        unlock_sent_q <= 1'b0;
        todo_line_q <= !start_first;
        todo_gated_q <= start_gated;
        committed_q <= start_commit && !start_aborted;
        commit_passed_q <= start_commit && !start_aborted;
        expired_q <= 1'b0;
      end else begin
        read_wait_q <= read_wait_d;

        if (access.read_poison) begin
          poison_q <= 1'b1;
        end
        if (access.debt) begin
          debt_q <= 1'b1;
        end
        // A commit is reported only in the incarnation and epoch that saw it,
        // because the master's new epochs reuse the old numbers.
        if (init_in || stop_in) begin
          unlock_sent_q <= 1'b0;
        end else if (unlock_fire) begin
          unlock_sent_q <= 1'b1;
        end
        if (load && load_kind == AccRead && mmio[load_line]) begin
          committed_q <= 1'b1;
        end
        if (load && (load_kind == AccWrite || (load_kind == AccRead && mmio[load_line]))) begin
          commit_passed_q <= 1'b1;
        end
        if (access.expire) begin
          expired_q <= 1'b1;
        end
      end

      if (state_q == StAlu) begin
        write_q <= alu_write;
      end
    end
  end

  // UNLOCK
  msg_tx_t unlock_msg;

  always_comb begin
    unlock_msg = '0;
    unlock_msg.dst = socket_mask_t'(1) << master_socket;
    unlock_msg.msg.mtype = MsgUnlock;
    unlock_msg.msg.src = socket_id;
    unlock_msg.msg.epoch = epoch_q;
    unlock_msg.msg.requester = requester_of(socket_id, cluster_q);
    unlock_msg.msg.tenant = tenant_q;
    unlock_msg.msg.lclass = lclass_q;
    unlock_msg.msg.debt = debt_q;
  end

  // The Unlock of an operation that the master's Init found would reach the
  // master's new incarnation as a commit of one of its epochs. InitAck carries
  // the commit instead.
  assign msg_tx.valid = state_q == StUnlock && !init_seen_q;
  assign msg_tx.flit  = unlock_msg;

  // OUTCOME
  // With a debt the core must not see its result before the flush that
  // precedes Resume, so the outcome waits for Resume of the epoch. A commit
  // that the master's Init found waits for the next Resume, debt or not,
  // because the init phase may still flush.
  lock_done_t outcome;

  always_comb begin
    outcome.cluster = cluster_q;
    outcome.status  = status_q;
    outcome.result  = status_q == RspOk ? result_q : '0;
  end

  assign exec.done_valid = state_q == StResult && release_ok;
  assign exec.done = outcome;

  // ABORT, INIT AND RESUME
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_pending_q <= 1'b0;
      ack_owed_q <= 1'b0;
      init_seen_q <= 1'b0;
      resume_seen_q <= 1'b0;
      early_abort_q <= 1'b0;
    end else if (start_fire) begin
      abort_pending_q <= 1'b0;
      ack_owed_q <= 1'b0;
      init_seen_q <= 1'b0;
      resume_seen_q <= 1'b0;
      early_abort_q <= 1'b0;
    end else begin
      if (abort_hits_op || (init_in && active)) begin
        abort_pending_q <= 1'b1;
      end
      if (abort_hits_op) begin
        ack_owed_q <= 1'b1;
      end else if (settled) begin
        ack_owed_q <= 1'b0;
      end
      if (init_in && active) begin
        init_seen_q <= 1'b1;
      end
      if (resume_in && active && (master_msg.epoch == epoch_q || init_seen_q)) begin
        resume_seen_q <= 1'b1;
      end
      if (init_in) begin
        resume_seen_q <= 1'b0;
      end
      if (holder.watchdog_release && active) begin
        resume_seen_q <= 1'b1;
      end

      // Resume closes the aborted epoch, so no start of it can follow and
      // the record must not match an epoch number reused later.
      if (abort_in && !active) begin
        early_abort_q <= 1'b1;
      end else if (resume_in) begin
        early_abort_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orphan_q <= 1'b0;
    end else if (init_in) begin
      orphan_q <= 1'b1;
    end else if (resume_in) begin
      orphan_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (abort_in && !active) begin
      early_epoch_q <= master_msg.epoch;
    end
  end

  // INIT ANSWER
  // Valid from the Init's delivery and held until the next Resume. The
  // operation found by the Init is the only one that can run before that
  // Resume, because every later start is refused.
  logic init_found;
  logic init_committed;
  logic init_debt;

  assign init_found = active && (init_in || (init_seen_q && orphan_q));
  assign init_committed = init_committed_q || (init_found && commit_passed_q);
  assign init_debt = init_debt_q || (init_found && debt_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_committed_q <= 1'b0;
      init_debt_q <= 1'b0;
    end else if (resume_in) begin
      init_committed_q <= 1'b0;
      init_debt_q <= 1'b0;
    end else begin
      init_committed_q <= init_committed;
      init_debt_q <= init_debt;
    end
  end

  // ABORT ANSWER
  // The executor's own Abort is answered once nothing is outstanding. Any
  // other Abort is answered at once, and only waits a cycle if both fall due
  // together.
  logic owed_fire;
  logic imm_fire;

  assign settled   = state_q == StResult || state_q == StIdle;
  assign owed_fire = ack_owed_q && settled;
  assign imm_fire  = imm_owed_q && !owed_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      imm_owed_q <= 1'b0;
      abort_done_q <= 1'b0;
      abort_epoch_q <= '0;
      abort_committed_q <= 1'b0;
      abort_debt_q <= 1'b0;
      torn_valid_q <= 1'b0;
    end else begin
      if (abort_now) begin
        imm_owed_q <= 1'b1;
      end else if (imm_fire) begin
        imm_owed_q <= 1'b0;
      end
      abort_done_q <= owed_fire || imm_fire;
      torn_valid_q <= torn_now;
      if (owed_fire) begin
        abort_epoch_q <= epoch_q;
        abort_committed_q <= unlock_sent_q;
        abort_debt_q <= debt_q;
      end else if (imm_fire) begin
        abort_epoch_q <= imm_epoch_q;
        abort_committed_q <= imm_committed_q;
        abort_debt_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (abort_now) begin
      imm_epoch_q <= master_msg.epoch;
      imm_committed_q <= op_seen_q && master_msg.epoch == epoch_q && unlock_sent_q;
    end
  end

  assign events.rmw_stray = access.stray;

  // HOLDER STATE
  // The executor is busy while it has an access outstanding or still to issue,
  // and an operation past its MMIO commit point keeps issuing after an Abort or
  // Init. Neither InitAck nor the local watchdog may pass in the gap between two
  // accesses of such a tail. A result held for Resume and a pending Unlock count
  // as idle, because both wait for the master.
  logic accesses_left;
  logic access_busy_q;

  assign accesses_left = state_q == StWrite || state_q == StPoison ||
      ((state_q == StRead || state_q == StAlu || state_q == StIssue) && !halt);

  // Registered for timing. A start is the only step from idle to busy, and it
  // sets the flop directly, so the flop never reports idle early.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_busy_q <= 1'b0;
    end else begin
      access_busy_q <= (start_fire && !start_aborted) || accesses_left || !access.quiet;
    end
  end

  assign holder.access_idle = !access_busy_q;
  assign holder.idle = state_q == StIdle;
  assign holder.abort_done = abort_done_q;
  assign holder.abort_epoch = abort_epoch_q;
  assign holder.abort_committed = abort_committed_q;
  assign holder.abort_debt = abort_debt_q;
  assign holder.expired_valid = access.expired_valid;
  assign holder.expired_addr = access.expired_addr;
  assign holder.torn_valid = torn_valid_q;
  assign holder.torn_addr0 = line_addr[0];
  assign holder.torn_addr1 = line_addr[1];
  assign holder.init_committed = init_committed;
  assign holder.init_debt = init_debt;

endmodule
