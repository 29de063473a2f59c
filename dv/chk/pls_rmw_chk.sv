// Bound assertions for the locked read-modify-write executor.
module pls_rmw_chk
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8
) (
    input logic    clk,
    input logic    rst_n,
    input socket_t socket_id,
    input timer_t  access_timeout,

    // Neighbours of the executor in the same copy
    input logic       master_link_valid,
    input link_flit_t master_link_flit,
    input logic       watchdog_release,
    input logic       master_msg_valid,
    input lock_msg_t  master_msg,

    input logic        start_valid,
    input logic        start_ready,
    input lock_class_e start_class,
    input epoch_t      start_epoch,
    input logic        done_valid,
    input logic        done_ready,
    input lock_done_t  done,

    input logic    tx_valid,
    input logic    tx_ready,
    input msg_tx_t tx_flit,

    input logic idle,
    input logic access_idle,
    input logic abort_done,
    input logic torn_valid,
    input logic init_committed,
    input logic init_debt,

    input logic           req_valid,
    input logic           req_ready,
    input fab_req_t       req_flit,
    input logic           rsp_ready,
    input logic           din_valid,
    input logic           din_ready,
    input logic           din_debt,
    input logic           din_hit,
    input logic     [1:0] stray,

    // Internal state
    input logic                 unlock_step,  // Unlock due, sent or dropped after the master's Init
    input logic [NUM_SLOTS-1:0] outstanding,
    input logic                 expire
);

  localparam int unsigned SlotW = $clog2(NUM_SLOTS);
  localparam int unsigned AccessMax = 2048;  // hardware maximum of the access limit

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic start_fire;
  logic done_fire;
  logic req_fire;
  logic unlock_fire;
  logic data_write;
  logic quiet;
  logic busy_q;
  logic unlock_sent_q;
  logic wrote_q;
  logic mmio_read_q;  // the operation issued an MMIO read, its commit point
  logic mmio_read;
  logic req_wait_q;  // the request offered in the cycle before was not taken
  logic commit_offer;  // first offer of the operation's commit access
  logic op_commit_q;
  logic op_debt_q;
  logic unlock_offered_q;
  epoch_t op_epoch_q;
  line_addr_t last_write_q;

  assign start_fire = start_valid && start_ready;
  assign done_fire = done_valid && done_ready;
  assign req_fire = req_valid && req_ready;
  assign unlock_fire = tx_valid && tx_ready;
  assign data_write = (req_flit.op == OpWriteUnique || req_flit.op == OpWriteNoSnoop) &&
      !req_flit.poison;
  assign quiet = outstanding == '0 && !req_valid;
  assign mmio_read = req_flit.op == OpReadNoSnoop && req_flit.attr == AttrMmio &&
      req_flit.byte_en != '0;

  // The commit access is the MMIO read of an operation with an MMIO line, and
  // the first write of any other. A write never precedes the MMIO read.
  assign commit_offer = req_valid && !req_wait_q && !op_commit_q && (mmio_read || data_write);

  // OPERATION BOOKKEEPING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_wait_q <= 1'b0;
      op_commit_q <= 1'b0;
      op_debt_q <= 1'b0;
      unlock_offered_q <= 1'b0;
    end else begin
      req_wait_q <= req_valid && !req_ready;
      if (start_fire) begin
        op_commit_q <= 1'b0;
        op_debt_q <= 1'b0;
        unlock_offered_q <= 1'b0;
      end else begin
        if (commit_offer) begin
          op_commit_q <= 1'b1;
        end
        if (din_valid && din_ready && din_hit && din_debt) begin
          op_debt_q <= 1'b1;
        end
        if (tx_valid) begin
          unlock_offered_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_fire) begin
      op_epoch_q <= start_epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      unlock_sent_q <= 1'b0;
      wrote_q <= 1'b0;
      mmio_read_q <= 1'b0;
    end else begin
      if (start_fire) begin
        busy_q <= 1'b1;
        unlock_sent_q <= 1'b0;
        wrote_q <= 1'b0;
        mmio_read_q <= 1'b0;
      end else if (done_fire) begin
        busy_q <= 1'b0;
      end
      if (unlock_fire) begin
        unlock_sent_q <= 1'b1;
      end
      if (req_fire && data_write) begin
        wrote_q <= 1'b1;
      end
      if (req_fire && mmio_read) begin
        mmio_read_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire && data_write) begin
      last_write_q <= req_flit.addr[PaW-1:LineOffsetW];
    end
  end

  // MASTER MESSAGES
  logic grant_in;
  logic init_in;
  logic resume_in;
  logic init_ack_out;  // first transmission of an InitAck to the master
  logic init_found_q;  // the open operation was found by the master's Init

  assign init_ack_out = master_link_valid && master_link_flit.msg_valid &&
      !master_link_flit.replayed && master_link_flit.msg.mtype == MsgInitAck;

  assign grant_in = master_msg_valid && master_msg.mtype == MsgGrant &&
      master_msg.requester[RequesterW-1-:SocketW] == socket_id;
  assign init_in = master_msg_valid && master_msg.mtype == MsgInit;
  assign resume_in = master_msg_valid && master_msg.mtype == MsgResume;

  // COMMIT DEADLINE
  // The commit access is offered fewer than the Grant's hold limit of cycles
  // after the cycle in which the Grant was delivered, the limit taken as at
  // most 16,384.
  logic        grant_seen_q;
  timer_t      grant_age_q;
  int unsigned grant_limit_q;
  epoch_t      grant_epoch_q;
  logic        deadline_own;
  logic        late_now;
  logic        op_late_q;  // the deadline passed before the commit access and any Unlock

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_seen_q <= 1'b0;
      grant_age_q  <= '0;
    end else if (grant_in) begin
      grant_seen_q <= 1'b1;
      grant_age_q  <= timer_t'(1);
    end else if (grant_age_q != '1) begin
      grant_age_q <= grant_age_q + timer_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (grant_in) begin
      grant_epoch_q <= master_msg.epoch;
      grant_limit_q <= int'(master_msg.local_limit) < HoldLimitMax ?
          int'(master_msg.local_limit) : HoldLimitMax;
    end
  end

  assign deadline_own = grant_seen_q && grant_epoch_q == op_epoch_q;
  assign late_now = busy_q && !op_commit_q && !unlock_offered_q && !tx_valid && !init_found_q &&
      !(deadline_own && int'(grant_age_q) < grant_limit_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_late_q <= 1'b0;
    end else if (start_fire) begin
      op_late_q <= 1'b0;
    end else if (late_now) begin
      op_late_q <= 1'b1;
    end
  end

  a_commit_deadline :
  assert property (commit_offer |-> busy_q && deadline_own && int'(grant_age_q) < grant_limit_q)
  else $error("commit access offered at or past the deadline of its Grant");

  a_late_no_unlock :
  assert property (op_late_q |-> !tx_valid)
  else $error("Unlock offered by an operation that missed its deadline");

  a_late_abort_fault :
  assert property (done_fire && (op_late_q || late_now) |-> done.status == RspFaultAbort)
  else $error("an operation that missed its deadline ended without RspFaultAbort");

  // MASTER'S INIT
  // The window runs from the Init's delivery to the next Resume. The
  // operation found by the Init reports in init_committed whether it reached
  // its commit access, and in init_debt whether it took a debt completion,
  // from the cycle the executor settles. Every Init judges afresh, so an Init
  // that finds the executor idle expects neither, whatever an earlier Init
  // found.
  logic init_window_q;
  logic init_acked_q;  // the socket's InitAck has left since the latest Init
  logic released_q;  // the local watchdog released the agents since the latest Init
  logic window_now;
  logic found_now;
  logic expect_committed;
  logic expect_debt;
  logic expect_committed_q;
  logic expect_debt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_window_q <= 1'b0;
      init_found_q  <= 1'b0;
      init_acked_q  <= 1'b0;
      released_q    <= 1'b0;
    end else begin
      if (init_in) begin
        init_window_q <= 1'b1;
      end else if (resume_in) begin
        init_window_q <= 1'b0;
      end
      if (init_in) begin
        init_found_q <= busy_q;
      end else if (start_fire) begin
        init_found_q <= 1'b0;
      end
      if (init_in) begin
        init_acked_q <= 1'b0;
      end else if (init_ack_out) begin
        init_acked_q <= 1'b1;
      end
      if (init_in) begin
        released_q <= 1'b0;
      end else if (watchdog_release) begin
        released_q <= 1'b1;
      end
    end
  end

  assign window_now = init_in || init_window_q;
  assign found_now = init_in ? busy_q : init_found_q;
  assign expect_committed = (expect_committed_q && !init_in) ||
      (window_now && found_now && op_commit_q);
  assign expect_debt = (expect_debt_q && !init_in) || (window_now && found_now && op_debt_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_committed_q <= 1'b0;
      expect_debt_q <= 1'b0;
    end else if (resume_in) begin
      expect_committed_q <= 1'b0;
      expect_debt_q <= 1'b0;
    end else begin
      expect_committed_q <= expect_committed;
      expect_debt_q <= expect_debt;
    end
  end

  a_init_committed :
  assert property (init_window_q && access_idle |-> init_committed == expect_committed)
  else $error("init_committed does not match the operation found by the master's Init");

  a_init_debt :
  assert property (init_window_q && access_idle |-> init_debt == expect_debt)
  else $error("init_debt does not match the operation found by the master's Init");

  a_init_clear :
  assert property (!init_window_q && !init_in |-> !init_committed && !init_debt)
  else $error("init_committed or init_debt set outside the master's init phase");

  // The local watchdog stands in for a Resume that never came
  a_init_result_held :
  assert property (done_valid && init_window_q && init_found_q && op_commit_q |-> released_q)
  else $error("result of a committed operation given to the core before the Resume after Init");

  a_init_no_old_unlock :
  assert property (tx_valid && tx_ready && init_found_q |-> !init_acked_q)
  else $error("Unlock of an epoch opened before the master's Init sent after InitAck");

  // COMMITTED TAIL
  // From the cycle the MMIO read is offered until the Unlock step, the
  // operation cannot be stopped and will still access the fabric.
  logic tail_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q <= 1'b0;
    end else if (unlock_step || start_fire || done_fire) begin
      tail_q <= 1'b0;
    end else if (req_valid && mmio_read) begin
      tail_q <= 1'b1;
    end
  end

  a_tail_no_init_ack :
  assert property (init_ack_out |-> !tail_q)
  else $error("InitAck sent to the master in the committed tail of an MMIO lock");

  a_tail_no_watchdog_release :
  assert property (watchdog_release |-> !tail_q)
  else $error("local watchdog released the agents in the committed tail of an MMIO lock");

  // MMIO ACCESS LIMIT
  // The limit is the smaller of access_timeout and 2,048 cycles, counted from
  // the cycle in which the fabric takes the request.
  logic                    mmio_open_q;
  logic        [SlotW-1:0] mmio_slot_q;
  timer_t                  mmio_age_q;
  int unsigned             access_limit;
  logic                    mmio_waiting;

  assign access_limit = int'(access_timeout) < AccessMax ? int'(access_timeout) : AccessMax;
  assign mmio_waiting = mmio_open_q && outstanding[mmio_slot_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mmio_open_q <= 1'b0;
      mmio_age_q  <= '0;
    end else if (req_fire && req_flit.attr == AttrMmio) begin
      mmio_open_q <= 1'b1;
      mmio_age_q  <= timer_t'(1);
    end else if (mmio_waiting) begin
      mmio_age_q <= mmio_age_q + timer_t'(mmio_age_q != '1);
    end else begin
      mmio_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire && req_flit.attr == AttrMmio) begin
      mmio_slot_q <= req_flit.tag[SlotW-1:0];
    end
  end

  a_mmio_access_max :
  assert property (mmio_waiting |-> int'(mmio_age_q) <= AccessMax)
  else $error("MMIO access outstanding past 2,048 cycles");

  a_mmio_access_ends :
  assert property (mmio_waiting && int'(mmio_age_q) >= access_limit |=> !outstanding[mmio_slot_q])
  else $error("MMIO access outstanding past its access limit");

  a_mmio_expire_not_early :
  assert property (expire |-> mmio_waiting && int'(mmio_age_q) >= access_limit)
  else $error("MMIO access expired before its access limit");

  a_mmio_single :
  assert property (req_fire && req_flit.attr == AttrMmio |-> !mmio_waiting)
  else $error("second MMIO access while one is timed");

  // HANDSHAKES
  a_req_hold :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req_flit))
  else $error("fabric request dropped or changed before ready");

  // The master's Init withdraws an Unlock that waits for the messenger
  a_tx_hold :
  assert property (tx_valid && !tx_ready && !init_in |=> tx_valid && $stable(tx_flit))
  else $error("Unlock dropped or changed before ready");

  a_done_hold :
  assert property (done_valid && !done_ready |=> done_valid && $stable(done))
  else $error("outcome dropped or changed before ready");

  // RESET
  a_reset_closed :
  assert property (@(posedge clk) disable iff (1'b0)
                   !rst_n |-> !start_ready && !rsp_ready && !din_ready)
  else $error("a port accepts a transfer in reset");

  // ONE OUTCOME PER OPERATION
  a_start_when_free :
  assert property (start_fire |-> !busy_q)
  else $error("operation started while another is open");

  a_done_when_busy :
  assert property (done_valid |-> busy_q)
  else $error("outcome without an operation");

  a_one_unlock :
  assert property (tx_valid |-> busy_q && !unlock_sent_q)
  else $error("second Unlock in one operation");

  a_unlock_type :
  assert property (tx_valid |-> tx_flit.msg.mtype == MsgUnlock)
  else $error("executor sent a message other than Unlock");

  // FABRIC ACCESSES
  a_own_source :
  assert property (req_valid |-> req_flit.src == node_of(socket_id, AgentRmw))
  else $error("request without the executor's source node");

  a_request_in_operation :
  assert property (req_valid |-> busy_q && !idle)
  else $error("request outside an operation");

  // A line write goes out only once the previous write and its confirming
  // read have completed, and the pair is written in address order. Slots 2
  // to 5 are the writes and confirming reads of both lines.
  a_write_alone :
  assert property (req_fire && data_write |-> outstanding[5:2] == '0)
  else $error("line write overlaps another write");

  a_write_order :
  assert property (req_fire && data_write && wrote_q |->
                   req_flit.addr[PaW-1:LineOffsetW] > last_write_q)
  else $error("split lock written out of address order");

  a_tag_free :
  assert property (req_fire |-> !outstanding[req_flit.tag[SlotW-1:0]])
  else $error("request reuses an outstanding tag");

  a_no_write_after_unlock :
  assert property (req_valid |-> !unlock_sent_q)
  else $error("access after Unlock");

  a_poison_cacheable :
  assert property (req_valid && req_flit.poison |->
                   req_flit.op == OpWriteUnique && req_flit.attr == AttrWriteBack &&
                   req_flit.byte_en == '1)
  else $error("poison written to a line that is not cacheable");

  // MMIO COMMIT
  // Slots 0 and 1 are the reads of the two lines
  a_mmio_read_last :
  assert property (req_fire && mmio_read |-> outstanding[1:0] == '0 && !wrote_q)
  else $error("MMIO read issued beside another read or after a write");

  a_committed_unlock :
  assert property (done_fire && mmio_read_q |-> unlock_sent_q || init_found_q)
  else $error("operation past its commit point ended without Unlock");

  a_stray_taken :
  assert property (stray[1] |-> $past(din_valid && din_ready && !din_hit))
  else $error("stray data reported without a stray data flit");

  // QUIET POINTS
  a_unlock_quiet :
  assert property (tx_valid |-> quiet)
  else $error("Unlock with an access outstanding");

  a_done_quiet :
  assert property (done_valid |-> quiet)
  else $error("outcome with an access outstanding");

  a_abort_quiet :
  assert property (abort_done |-> $past(quiet))
  else $error("Abort answered with an access outstanding");

  a_idle_quiet :
  assert property (idle |-> quiet && !busy_q)
  else $error("idle with an operation or access open");

  // COVERAGE
  c_split_write :
  cover property (req_fire && data_write && wrote_q);

  c_confirm_read :
  cover property (req_fire && req_flit.op == OpReadNoSnoop && req_flit.byte_en == '0);

  c_torn :
  cover property (torn_valid);

  c_debt :
  cover property (din_valid && din_ready && din_debt);

  c_abort_done :
  cover property (abort_done);

  c_start_op :
  cover property (start_fire && start_class == ClassSplitPage);

  c_fault_done :
  cover property (done_fire && done.status != RspOk);

  c_mmio_expire :
  cover property (expire);

  c_mmio_expire_max :
  cover property (expire && int'(mmio_age_q) == AccessMax);

  c_deadline_missed :
  cover property (done_fire && op_late_q);

  c_init_committed :
  cover property (init_window_q && access_idle && init_committed);

  c_init_debt :
  cover property (init_window_q && access_idle && init_debt);

endmodule

// The messenger is a sibling of the executor in pls_top and is reached upward
// by its instance name, because no executor port carries its flits.
bind pls_rmw pls_rmw_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .socket_id        (socket_id),
    .access_timeout   (access_timeout),
    .master_link_valid(u_xmsg.link_tx_valid[master_socket]),
    .master_link_flit (u_xmsg.link_tx_flit[master_socket]),
    .watchdog_release (holder.watchdog_release),
    .master_msg_valid (msg_rx.valid[master_socket]),
    .master_msg       (msg_rx.msg[master_socket]),
    .start_valid      (exec.start_valid),
    .start_ready      (exec.start_ready),
    .start_class      (exec.start_op.lclass),
    .start_epoch      (exec.start_op.epoch),
    .done_valid       (exec.done_valid),
    .done_ready       (exec.done_ready),
    .done             (exec.done),
    .tx_valid         (msg_tx.valid),
    .tx_ready         (msg_tx.ready),
    .tx_flit          (msg_tx.flit),
    .idle             (holder.idle),
    .access_idle      (holder.access_idle),
    .abort_done       (holder.abort_done),
    .torn_valid       (holder.torn_valid),
    .init_committed   (holder.init_committed),
    .init_debt        (holder.init_debt),
    .req_valid        (fb_req.valid),
    .req_ready        (fb_req.ready),
    .req_flit         (fb_req.flit),
    .rsp_ready        (fb_rsp.ready),
    .din_valid        (fb_din.valid),
    .din_ready        (fb_din.ready),
    .din_debt         (fb_din.flit.debt),
    .din_hit          (u_access.din_hit),
    .stray            (events.rmw_stray),
    .unlock_step      (state_q == StUnlock),
    .outstanding      (u_access.outstanding_q),
    .expire           (u_access.expire_now)
);
