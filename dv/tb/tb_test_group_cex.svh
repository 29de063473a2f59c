// Counterexamples of the two-level model and review cases on the grouped build
class tb_test_group_cex;
  tb_env  env;
  tb_cfg  cfg;
  tb_test base;

  typedef struct {
    longint cycle;
    int unsigned source;
    int unsigned destination;
    link_flit_t flit;
  } tb_sent_t;

  // LINK AND PORT LOG
  tb_sent_t sent[$];  // every message that left on a link, replays included
  longint released[MaxSockets][$];  // home slices of the socket left the stop
  longint rmw_issued[MaxSockets][$];  // executor requests taken by the fabric
  longint watch_start = -1;

  function new(tb_test base);
    this.base = base;
    this.env  = base.env;
    this.cfg  = base.cfg;
  endfunction

  // MONITOR
  task watch();
    bit stopped[MaxSockets];
    foreach (stopped[s]) stopped[s] = 1'b1;
    watch_start = env.cycle;

    // A copy may leave reset with its home slices running for a few cycles,
    // so only a fall of the stop outside reset counts as a release.

    forever begin
      env.wait_cycles(1);
      for (int s = 0; s < cfg.num_sockets; s++) begin
        bit now_stopped;
        if (!env.in_reset[s]) begin
          for (int d = 0; d < cfg.num_sockets; d++) begin
            int port;
            tb_sent_t item;
            if (!cfg.linked(s, d)) continue;
            port = cfg.port_of(s, d);
            if (!env.vif[s].link_tx_valid_q[port] || !env.vif[s].link_tx_flit_q[port].msg_valid)
              continue;
            item.cycle = env.cycle;
            item.source = s;
            item.destination = d;
            item.flit = env.vif[s].link_tx_flit_q[port];
            sent.push_back(item);
          end
          if (env.vif[s].rmw_req_fire_q[0]) rmw_issued[s].push_back(env.cycle);
        end
        now_stopped = !env.in_reset[s] && env.vif[s].hs_stop != '0;
        if (stopped[s] && !now_stopped && !env.in_reset[s]) released[s].push_back(env.cycle);
        stopped[s] = now_stopped;
      end
    end
  endtask

  // First message of a type that left on a link after a cycle, replays left
  // out, or -1. A negative epoch or requester matches any.
  function int find_sent(int unsigned source, int unsigned destination, msg_type_e mtype,
                         longint after, int epoch = -1, int requester = -1);
    foreach (sent[i]) begin
      lock_msg_t msg;
      msg = sent[i].flit.msg;
      if (sent[i].cycle <= after || sent[i].source != source ||
          sent[i].destination != destination || sent[i].flit.replayed || msg.mtype != mtype)
        continue;
      if (epoch >= 0 && int'(msg.epoch) != epoch) continue;
      if (requester >= 0 && int'(msg.requester) != requester) continue;
      return i;
    end
    return -1;
  endfunction

  function int unsigned count_sent(int unsigned source, int unsigned destination, msg_type_e mtype,
                                   longint after, int epoch = -1);
    int unsigned count;
    count = 0;
    foreach (sent[i])
    if (sent[i].cycle > after && sent[i].source == source &&
          sent[i].destination == destination && !sent[i].flit.replayed &&
          sent[i].flit.msg.mtype == mtype && (epoch < 0 || int'(sent[i].flit.msg.epoch) == epoch))
      count++;
    return count;
  endfunction

  task wait_sent(int unsigned source, int unsigned destination, msg_type_e mtype, longint after,
                 int epoch, int requester, int unsigned limit, output int index);
    int unsigned waited;
    waited = 0;
    index  = find_sent(source, destination, mtype, after, epoch, requester);
    while (index < 0 && waited < limit && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      index = find_sent(source, destination, mtype, after, epoch, requester);
    end
  endtask

  function longint first_release(int unsigned socket, longint after);
    foreach (released[socket][i]) if (released[socket][i] > after) return released[socket][i];
    return -1;
  endfunction

  // First message of a type delivered to a socket after a cycle, from the
  // environment's receive log, or -1
  function longint delivered_at(int unsigned socket, int unsigned sender, msg_type_e mtype,
                                longint after, int epoch = -1);
    foreach (env.rx_log[socket][i])
    if (env.rx_log_cycle[socket][i] > after && int'(env.rx_log[socket][i].msg.src) == sender &&
          env.rx_log[socket][i].msg.mtype == mtype &&
          (epoch < 0 || int'(env.rx_log[socket][i].msg.epoch) == epoch))
      return env.rx_log_cycle[socket][i];
    return -1;
  endfunction

  function int unsigned answers_of(int unsigned socket);
    int unsigned count;
    count = 0;
    for (int c = 0; c < NumClusters; c++) count += env.clusters[socket][c].locks_done;
    return count;
  endfunction

  task wait_granted(tb_cluster cluster, int unsigned limit, output tb_lock lock);
    int unsigned waited;
    waited = 0;
    lock   = null;
    while ((lock == null || !lock.granted) && waited < limit && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      lock = base.recovery.lock_of(cluster);
    end
  endtask

  task set_access_limit(int unsigned socket, int unsigned cycles, output bit done);
    logic [31:0] rdata;
    bit error;
    base.recovery.apb_access(socket, 1'b1, RegTimerAccess, 32'(cycles), rdata, error);
    if (error) env.error("the access limit cannot be raised over APB");
    done = !error;
  endtask

  // G1, STOPACK AFTER THE ABORTACK
  // A read of a cluster of the relay's socket (of the relayed member with
  // +stuck_member) stays at its home, so the stop times out. The read
  // completes after the relay has answered AbortAck for the group and before
  // the Resume is back, so that socket's stop controller can still send its
  // StopAck of the aborted epoch.
  task ack_after_abort();
    tb_cluster reader;
    tb_cluster requester;
    tb_lock lock;
    fab_req_t req;
    line_addr_t line;
    lock_msg_t answer;
    logic [31:0] info;
    bit error;
    int epoch;
    int index;
    int unsigned reads;
    int unsigned done;
    longint answered_at;
    longint completed_at;
    longint resume_at;
    int unsigned stuck;
    int member_abort_ack;
    int member_stop_ack;
    string what;
    what = "StopAck after the AbortAck";
    stuck = $test$plusargs("stuck_member") ? base.group.relayed_member() : cfg.relay;
    reader = env.clusters[stuck][5];
    requester = env.clusters[base.group.master_member()][3];
    base.recovery.prepare();
    env.keep_rx[cfg.relay] = 1'b1;

    req = reader.blank_req();
    req.op = OpReadNoSnoop;
    req.attr = AttrUncached;
    req.addr = tb_mem_addr(RegionUncached, stuck, 6, 0);
    req.byte_en = 64'hff;
    line = tb_line_of(req.addr);
    env.line_stalled[line] = 1'b1;
    void'(reader.issue(TxnUcRead, req));
    reads = reader.completed;
    env.wait_cycles(300);

    done = requester.locks_done;
    requester.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, requester.socket, 2, 0), AttrUncached, AmoAdd, Size8, 128'h5, '0
        ));
    wait_granted(requester, 4000, lock);
    if (lock == null || !lock.granted) begin
      env.error($sformatf("%s: the lock was never selected", what));
      return;
    end
    epoch = lock.epoch;

    // Release the read once the group's AbortAck has left
    wait_sent(cfg.relay, cfg.master, MsgAbortAck, watch_start, epoch, -1, 20000, index);
    if (index < 0) begin
      env.error($sformatf("%s: the relay sent no AbortAck(%0d)", what, epoch));
      env.line_stalled.delete(line);
      return;
    end
    answered_at = sent[index].cycle;
    answer = sent[index].flit.msg;
    env.line_stalled.delete(line);
    while (reader.completed == reads && env.cycle < answered_at + 2000 && !env.finished)
      env.wait_cycles(1);
    completed_at = reader.completed == reads ? -1 : env.cycle;
    base.wait_locks(requester, done + 1, 20000);
    base.recovery.expect_resumed(epoch, what);

    // The read must complete inside the window, or the case did not happen.
    resume_at = delivered_at(cfg.relay, cfg.master, MsgResume, answered_at, epoch);
    if (completed_at < 0) env.error($sformatf("%s: the stalled read never completed", what));
    else if (resume_at >= 0 && completed_at >= resume_at)
      env.error($sformatf(
                "%s: the read completed in cycle %0d, after Resume(%0d) reached the relay in cycle %0d",
                what,
                completed_at,
                epoch,
                resume_at
                ));

    base.recovery.expect_lock_answer(requester, done, RspFaultAbort, what);
    base.recovery.expect_abort(epoch, CauseStopTimeout, what);
    if (count_sent(cfg.relay, cfg.master, MsgAbortAck, watch_start, epoch) != 1)
      env.error($sformatf(
                "%s: the relay sent %0d AbortAck(%0d), expected one",
                what,
                count_sent(
                    cfg.relay, cfg.master, MsgAbortAck, watch_start, epoch
                ),
                epoch
                ));
    if (count_sent(cfg.relay, cfg.master, MsgStopAck, watch_start, epoch) != 0)
      env.error($sformatf("%s: the relay sent StopAck(%0d) for the aborted stop", what, epoch));
    if (!answer.stuck_valid || int'(msg_stuck_socket(
            answer
        )) != stuck || int'(answer.stuck_agent) != reader.index)
      env.error($sformatf(
                "%s: the relay's AbortAck(%0d) names agent %0d of socket %0d (valid %0b), expected agent %0d of socket %0d",
                what,
                epoch,
                answer.stuck_agent,
                msg_stuck_socket(
                    answer
                ),
                answer.stuck_valid,
                reader.index,
                stuck
                ));
    base.recovery.expect_logged(cfg.master, CauseStopTimeout, epoch, reader.index, what);
    base.recovery.apb_access(cfg.master, 1'b0, RegErrInfo, '0, info, error);
    if (!error && int'(info[6:4]) != stuck)
      env.error($sformatf(
                "%s: the system master logged socket %0d, expected %0d", what, info[6:4], stuck));
    $display(
        "%s: socket %0d stuck, AbortAck(%0d) left in cycle %0d, read completed in cycle %0d, Resume at the relay in cycle %0d",
        what, stuck, epoch, answered_at, completed_at, resume_at);

    // Only a member's link shows that its StopAck followed its AbortAck, so
    // there the case must be seen to happen.
    if (stuck != cfg.relay) begin
      member_abort_ack = find_sent(stuck, cfg.relay, MsgAbortAck, watch_start, epoch);
      member_stop_ack  = find_sent(stuck, cfg.relay, MsgStopAck, watch_start, epoch);
      $display("%s: socket %0d sent AbortAck(%0d) in cycle %0d and StopAck(%0d) in cycle %0d",
               what, stuck, epoch, member_abort_ack >= 0 ? sent[member_abort_ack].cycle : -1,
               epoch, member_stop_ack >= 0 ? sent[member_stop_ack].cycle : -1);
      if (member_abort_ack < 0 || member_stop_ack < 0 ||
          sent[member_stop_ack].cycle <= sent[member_abort_ack].cycle)
        env.error(
            $sformatf(
            "%s: socket %0d sent no StopAck(%0d) after its AbortAck(%0d)", what, stuck, epoch, epoch
            ));
    end

    env.wait_cycles(500);
    base.recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 3, 0),
                                 what);
    base.recovery.expect_lock_ok(env.clusters[cfg.relay][7], tb_mem_addr(
                                 RegionUncached, cfg.relay, 3, 0), what);
    base.recovery.expect_lock_ok(env.clusters[base.group.relayed_member()][7], tb_mem_addr(
                                 RegionUncached, base.group.relayed_member(), 3, 0), what);
  endtask

  // G2, AN UNLOCK LOST WITH THE RELAY'S COPY
  // The relayed member's locked MMIO read passes held DMA writes, so its
  // Unlock carries debt. The relay's copy is reset while that Unlock is on
  // the member's link.
  task relay_unlock();
    tb_device device;
    tb_cluster requester;
    tb_lock lock;
    lock_msg_t unlock;
    lock_msg_t member_answer;
    lock_msg_t group_answer;
    int unsigned member;
    int unsigned done;
    int unsigned last_seq;
    int unsigned older_open;
    int epoch;
    int index;
    int init_ack;
    int abort_ack;
    longint reset_at;
    longint flush_at;
    string what;
    what = "Unlock lost with the relay's copy";
    member = base.group.relayed_member();
    device = env.devices[member][0];
    requester = env.clusters[member][9];
    base.recovery.prepare();

    done = requester.locks_done;
    requester.push_locked(
        base.locked(tb_mmio_addr(device.socket, 0, 1, 8), AttrMmio, AmoAdd, Size8, 128'h61, '0));
    while (env.model.holder == null && !env.finished) env.wait_cycles(1);
    lock = env.model.holder;
    while (env.model.rmw_open[member] == 0 && !env.finished) env.wait_cycles(1);
    for (int i = 0; i < 4; i++)
      device.new_dma_write(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + i, 0), '1,
                           device.random_line());
    last_seq = device.next_seq;
    epoch = lock.epoch;

    wait_sent(member, cfg.relay, MsgUnlock, watch_start, epoch, -1, 20000, index);
    if (index < 0) begin
      env.error($sformatf("%s: socket %0d sent no Unlock(%0d)", what, member, epoch));
      return;
    end
    unlock = sent[index].flit.msg;
    env.reset_socket(cfg.relay, 8);
    reset_at = env.reset_release[cfg.relay] - 8;

    // the core's answer and the writes ahead of it
    while (requester.locks_done == done && env.cycle < reset_at + 40000 && !env.finished)
      env.wait_cycles(1);
    older_open = base.recovery.posted_open_below(device, last_seq);
    base.recovery.wait_resume(epoch);
    env.wait_cycles(1000);

    if (!unlock.debt) env.error($sformatf("%s: Unlock(%0d) carried no debt", what, epoch));
    if (sent[index].cycle + longint'(cfg.link_latency_fixed[member][cfg.relay]) <= reset_at)
      env.error($sformatf("%s: Unlock(%0d) reached the relay before its reset", what, epoch));
    base.recovery.expect_lock_answer(requester, done, RspOk, what);
    if (requester.locks_done != done && older_open != 0)
      env.error($sformatf(
                "%s: the core got its result with %0d older posted writes not yet visible",
                what,
                older_open
                ));
    if (!(env.model.resume_delivered.exists(epoch) && env.model.resume_delivered[epoch][member]))
      env.error($sformatf("%s: Resume(%0d) never reached socket %0d", what, epoch, member));
    base.recovery.expect_abort(epoch, CausePeerRestart, what);

    // InitAck, then the committed AbortAck with debt, from the member
    init_ack  = find_sent(member, cfg.relay, MsgInitAck, reset_at);
    abort_ack = find_sent(member, cfg.relay, MsgAbortAck, reset_at, epoch);
    if (init_ack < 0)
      env.error($sformatf("%s: socket %0d never answered the relay's Init", what, member));
    if (abort_ack < 0) begin
      env.error($sformatf("%s: socket %0d sent no AbortAck(%0d)", what, member, epoch));
    end else begin
      member_answer = sent[abort_ack].flit.msg;
      if (init_ack >= 0 && sent[abort_ack].cycle < sent[init_ack].cycle)
        env.error($sformatf(
                  "%s: socket %0d sent AbortAck(%0d) before its InitAck", what, member, epoch));
      if (!member_answer.committed || !member_answer.debt)
        env.error($sformatf(
                  "%s: AbortAck(%0d) of socket %0d says committed %0b debt %0b, expected both",
                  what,
                  epoch,
                  member,
                  member_answer.committed,
                  member_answer.debt
                  ));
    end
    if (!(env.model.abort_ack_msg.exists(
            epoch
        ) && env.model.abort_ack_msg[epoch].exists(
            cfg.relay
        ))) begin
      env.error($sformatf("%s: the relay sent no AbortAck(%0d)", what, epoch));
    end else begin
      group_answer = env.model.abort_ack_msg[epoch][cfg.relay];
      if (!group_answer.committed || !group_answer.debt)
        env.error($sformatf(
                  "%s: the relay's AbortAck(%0d) says committed %0b debt %0b, expected both",
                  what,
                  epoch,
                  group_answer.committed,
                  group_answer.debt
                  ));
    end

    // the flush after the last AbortAck, then Resume
    flush_at = env.model.repeated_flush(epoch);
    if (flush_at < 0)
      env.error($sformatf("%s: no Flush(%0d) followed the last AbortAck", what, epoch));
    else
      for (int d = 0; d < cfg.num_sockets; d++)
        if (cfg.is_child(
                d
            ) && env.model.resume_cycle.exists(
                epoch
            ) && env.model.resume_cycle[epoch][d] != 0 &&
                env.model.resume_cycle[epoch][d] < flush_at)
          env.error($sformatf("%s: Resume(%0d) to socket %0d left before the Flush", what, epoch, d
                    ));
    base.recovery.expect_resumed(epoch, what);
    base.recovery.expect_lock_ok(env.clusters[member][11], tb_mem_addr(RegionUncached, member, 13, 0
                                 ), what);
    base.recovery.expect_lock_ok(env.clusters[cfg.relay][11], tb_mem_addr(
                                 RegionUncached, cfg.relay, 13, 0), what);
  endtask

  // G3, A RESTARTED MEMBER GETS THE OLD EPOCH'S MESSAGES
  // The relayed member's request is selected, and its copy is reset once the
  // system master has sent StopReq (plusarg stale_type=2) or Grant (4). The
  // member link is short and the link between the group masters long, so the
  // member's Init reaches the relay first and the old message follows it.
  task member_stale();
    tb_cluster requester;
    tb_cluster other;
    tb_lock lock;
    msg_type_e stale;
    int unsigned type_code;
    int unsigned member;
    int unsigned completed;
    int unsigned expected_count;
    int epoch;
    int index;
    int unlock;
    longint reset_at;
    longint init_at_relay;
    longint stale_at_relay;
    longint session_at;
    logic [31:0] count;
    string what;
    if (!$value$plusargs("stale_type=%d", type_code)) type_code = MsgStopReq;
    stale = msg_type_e'(type_code);
    what  = $sformatf("member reset after the system master sent %s", stale.name());
    if (!(stale inside {MsgStopReq, MsgGrant})) begin
      env.error($sformatf("%s: stale_type must name StopReq or Grant", what));
      return;
    end
    member = base.group.relayed_member();
    requester = env.clusters[member][4];
    other = env.clusters[base.group.master_member()][6];
    base.recovery.prepare();
    env.keep_rx[cfg.relay] = 1'b1;
    env.keep_rx[member] = 1'b1;

    requester.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, member, 8, 0), AttrUncached, AmoAdd, Size8, 128'h9, '0));
    wait_sent(cfg.master, cfg.relay, stale, watch_start, -1, int'(requester_of(
              socket_t'(member), cluster_t'(requester.index))), 20000, index);
    if (index < 0) begin
      env.error($sformatf("%s: the system master never sent it", what));
      return;
    end
    epoch = int'(sent[index].flit.msg.epoch);
    env.reset_socket(member, 8);
    reset_at  = env.reset_release[member] - 8;
    completed = requester.completed;
    base.recovery.wait_resume(epoch);
    env.wait_cycles(3000);

    // The case needs the member's Init at the relay ahead of the old message.
    init_at_relay  = delivered_at(cfg.relay, member, MsgInit, reset_at);
    stale_at_relay = delivered_at(cfg.relay, cfg.master, stale, reset_at - 1000, epoch);
    if (init_at_relay < 0 || stale_at_relay < 0 || stale_at_relay <= init_at_relay)
      env.error($sformatf(
                "%s: the relay took %s(%0d) in cycle %0d and the member's Init in cycle %0d, not in that order",
                what,
                stale.name(),
                epoch,
                stale_at_relay,
                init_at_relay
                ));

    // Messages for the new copy count from the relay's InitAck on.
    session_at = delivered_at(member, cfg.relay, MsgInitAck, reset_at);
    if (session_at < 0) session_at = delivered_at(member, cfg.master, MsgInitAck, reset_at);
    if (session_at < 0)
      env.error($sformatf("%s: the relay never answered the new copy's Init", what));
    else if (delivered_at(
            member, cfg.master, stale, session_at, epoch
        ) < 0 && delivered_at(
            member, cfg.relay, stale, session_at, epoch
        ) < 0)
      env.error($sformatf("%s: %s(%0d) never reached the new copy", what, stale.name(), epoch));
    // The new copy has no entry of the old epoch, so its Abort counts too.
    expected_count = 0;
    foreach (env.rx_log[member][i]) begin
      lock_msg_t msg;
      msg = env.rx_log[member][i].msg;
      if (session_at >= 0 && env.rx_log_cycle[member][i] > session_at &&
          !env.rx_log[member][i].replayed &&
          (msg.mtype inside {MsgStopReq, MsgGrant, MsgDeny} ||
           (msg.mtype == MsgAbort && int'(msg.epoch) == epoch)) &&
          int'(msg.requester) / NumClusters == member)
        expected_count++;
    end
    base.regs.read_reg(member, "STALE_INTAKE", count);
    if (count != expected_count)
      env.error($sformatf(
                "%s: STALE_INTAKE of socket %0d reads %0d, expected %0d",
                what,
                member,
                count,
                expected_count
                ));

    // The new copy answers a Grant with an Unlock that touched nothing.
    unlock = find_sent(member, cfg.relay, MsgUnlock, reset_at, epoch);
    if (stale == MsgGrant && unlock < 0)
      env.error($sformatf("%s: the new copy never answered Grant(%0d) with Unlock", what, epoch));
    else if (stale == MsgGrant && sent[unlock].flit.msg.debt)
      env.error($sformatf("%s: the new copy's Unlock(%0d) carries debt", what, epoch));
    else if (stale == MsgStopReq && unlock >= 0)
      env.error($sformatf("%s: the new copy sent Unlock(%0d) without a Grant", what, epoch));
    foreach (rmw_issued[member][i])
      if (rmw_issued[member][i] > reset_at) begin
        env.error($sformatf(
                  "%s: the executor of socket %0d issued a request in cycle %0d after its reset",
                  what,
                  member,
                  rmw_issued[member][i]
                  ));
        break;
      end

    base.recovery.expect_abort(epoch, CausePeerRestart, what);
    base.recovery.expect_resumed(epoch, what);
    if (requester.completed != completed)
      env.error($sformatf(
                "%s: cluster %0d.%0d got %0d responses after its reset",
                what,
                member,
                requester.index,
                requester.completed - completed
                ));
    base.recovery.expect_lock_ok(env.clusters[member][5], tb_mem_addr(RegionUncached, member, 9, 0),
                                 what);
    base.recovery.expect_lock_ok(other, tb_mem_addr(RegionUncached, other.socket, 9, 0), what);
  endtask

  // G4, THE SYSTEM MASTER RESET WITH A GRANT ON ITS WAY
  // The relay's socket holds a lock across two device lines, each access
  // taking 1,900 cycles. The system master is reset while Grant is on the
  // link to the relay, and a cluster of socket 1 writes the second line as
  // soon as its port opens.
  task master_grant();
    tb_device device;
    tb_cluster requester;
    tb_cluster writer;
    tb_lock lock;
    paddr_t second_line;
    line_t written;
    bit done_set;
    int unsigned done;
    int index;
    longint reset_at;
    longint tail_end;
    longint relay_ack;
    string what;
    what = "system master reset with Grant on its way";
    device = env.devices[cfg.relay][1];
    requester = env.clusters[cfg.relay][5];
    writer = env.clusters[base.group.master_member()][7];
    second_line = tb_mmio_addr(device.socket, 1, 5, 0);
    base.recovery.prepare();
    env.keep_rx[cfg.relay] = 1'b1;
    set_access_limit(cfg.relay, 2000, done_set);
    if (!done_set) return;

    done = requester.locks_done;
    base.recovery.device_latencies(1900);
    requester.push_locked(
        base.locked(tb_mmio_addr(device.socket, 1, 4, 60), AttrMmio, AmoAdd, Size8, 128'h0202, '0));
    wait_sent(cfg.master, cfg.relay, MsgGrant, watch_start, -1, int'(requester_of(
              socket_t'(cfg.relay), cluster_t'(requester.index))), 20000, index);
    if (index < 0) begin
      env.error($sformatf("%s: the system master never sent the Grant", what));
      base.recovery.device_latencies(0);
      return;
    end
    lock = base.recovery.lock_of(requester);
    env.reset_socket(cfg.master, 8);
    reset_at = env.reset_release[cfg.master] - 8;
    written  = base.recovery.issue_mmio_write(writer, second_line);

    base.wait_locks(requester, done + 1, 40000);
    while (!writer.quiet() && env.cycle < reset_at + 40000 && !env.finished) env.wait_cycles(8);
    base.recovery.device_latencies(0);
    env.wait_cycles(500);

    if (delivered_at(cfg.relay, cfg.master, MsgGrant, reset_at) < 0)
      env.error($sformatf("%s: the Grant reached the relay before the reset", what));
    base.recovery.expect_lock_answer(requester, done, RspOk, what);
    if (lock == null || !lock.values_known || !lock.complete) begin
      env.error($sformatf("%s: the executor never finished the lock", what));
      return;
    end

    // No socket leaves the stop before the executor's last access and the
    // relay's InitAck.
    tail_end  = lock.last_completion;
    relay_ack = env.model.init_ack_cycle[cfg.relay];
    if (relay_ack < 0)
      env.error($sformatf("%s: the relay's InitAck never reached the system master", what));
    for (int s = 0; s < cfg.num_sockets; s++) begin
      longint left_at;
      left_at = first_release(s, reset_at);
      if (left_at < 0)
        env.error($sformatf("%s: socket %0d never left the stop after the reset", what, s));
      else if (left_at <= tail_end || (relay_ack >= 0 && left_at <= relay_ack))
        env.error($sformatf(
                  "%s: socket %0d left the stop in cycle %0d, executor idle in cycle %0d, relay's InitAck in cycle %0d",
                  what,
                  s,
                  left_at,
                  tail_end,
                  relay_ack
                  ));
    end
    if (!writer.quiet())
      env.error(
          $sformatf(
          "%s: the write of cluster %0d.%0d never completed", what, writer.socket, writer.index));
    else base.recovery.expect_write_after_lock(lock, device, writer, second_line, written, what);
    $display("%s: reset in cycle %0d, executor idle in cycle %0d, relay's InitAck in cycle %0d",
             what, reset_at, tail_end, relay_ack);
    base.recovery.expect_lock_ok(writer, tb_mem_addr(RegionUncached, writer.socket, 17, 0), what);
    base.recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, cfg.relay, 17, 0), what);
  endtask

  // G5, THE RELAY'S OWN SOCKET IN A COMMITTED TAIL
  // The relay's socket holds a lock across two device lines with every
  // access near the hardware maximum of the access limit. The system master
  // is reset just after the first MMIO read, and a lock of socket 1 waits
  // for the next epoch.
  task master_own();
    localparam int unsigned DeviceWait = 1950;
    tb_device device;
    tb_cluster requester;
    tb_cluster next;
    tb_lock lock;
    tb_lock next_lock;
    bit done_set;
    int unsigned done;
    int unsigned next_done;
    int init_ack;
    int stop_ack;
    longint reset_at;
    longint tail_end;
    longint wait_end;
    string what;
    what = "system master reset in the relay socket's committed tail";
    device = env.devices[cfg.relay][2];
    requester = env.clusters[cfg.relay][6];
    next = env.clusters[base.group.master_member()][8];
    base.recovery.prepare();
    set_access_limit(cfg.relay, AccessLimitMax, done_set);
    if (!done_set) return;

    done = requester.locks_done;
    base.recovery.device_latencies(DeviceWait);
    requester.push_locked(
        base.locked(tb_mmio_addr(device.socket, 2, 4, 60), AttrMmio, AmoAdd, Size8, 128'h0303, '0));
    base.recovery.wait_mmio_read(requester, lock);
    if (lock == null) begin
      env.error($sformatf("%s: the lock issued no MMIO read within 4000 cycles", what));
      base.recovery.device_latencies(0);
      return;
    end

    env.reset_socket(cfg.master, 8);
    reset_at  = env.reset_release[cfg.master] - 8;
    next_done = next.locks_done;
    next.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, next.socket, 18, 0), AttrUncached, AmoAdd, Size8, 128'h7, '0));
    base.wait_locks(requester, done + 1, 40000);
    base.recovery.device_latencies(0);
    base.wait_locks(next, next_done + 1, 40000);
    env.wait_cycles(1000);

    base.recovery.expect_lock_answer(requester, done, RspOk, what);
    tail_end = lock.last_completion;
    if (!lock.complete || lock.access_lost)
      env.error($sformatf("%s: the executor did not finish the lock", what));

    // The relay answers only once its own socket is idle, unless its init
    // wait has run.
    init_ack = find_sent(cfg.relay, cfg.master, MsgInitAck, reset_at);
    wait_end = env.model.relay.init_taken + env.model.relay.init_wait();
    if (init_ack < 0)
      env.error($sformatf("%s: the relay never answered the system master's Init", what));
    else if (sent[init_ack].cycle <= tail_end && sent[init_ack].cycle < wait_end)
      env.error($sformatf(
                "%s: the relay answered Init in cycle %0d, its socket's executor idle in cycle %0d and its init wait to run until %0d",
                what,
                sent[init_ack].cycle,
                tail_end,
                wait_end
                ));

    // The next epoch stops every socket and ends without an abort.
    next_lock = base.recovery.lock_of(next);
    base.recovery.expect_lock_answer(next, next_done, RspOk, what);
    if (next_lock != null && next_lock.epoch >= 0) begin
      if (env.model.aborted.exists(next_lock.epoch))
        env.error($sformatf(
                  "%s: the next epoch %0d ended in an abort with %s",
                  what,
                  next_lock.epoch,
                  env.model.abort_cause_of[next_lock.epoch].name()
                  ));
      stop_ack = find_sent(cfg.relay, cfg.master, MsgStopAck, reset_at, next_lock.epoch);
      if (stop_ack < 0)
        env.error($sformatf("%s: the relay sent no StopAck(%0d)", what, next_lock.epoch));
    end
    $display(
        "%s: reset in cycle %0d, executor idle in cycle %0d, relay's InitAck in cycle %0d, its init wait to %0d",
        what, reset_at, tail_end, init_ack >= 0 ? sent[init_ack].cycle : -1, wait_end);
    base.recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, cfg.relay, 18, 0), what);
  endtask

  // H1 ON THE RELAYED MEMBER
  // The init_floor case with the lock on socket 3: its TIMER_ACCESS above the
  // system master's, every access of the two-line tail answered at 1,900
  // cycles, the system master reset just after the first MMIO read, and a
  // cluster of the system master writing the second line once its port opens.
  task init_floor();
    tb_device device;
    tb_cluster requester;
    tb_cluster writer;
    tb_lock lock;
    paddr_t second_line;
    line_t written;
    bit done_set;
    int unsigned member;
    int unsigned done;
    int unsigned reads;
    int unsigned writes;
    longint reset_at;
    longint tail_end;
    longint resume_at;
    string what;
    what = "system master reset in the relayed member's committed tail";
    member = base.group.relayed_member();
    device = env.devices[member][1];
    requester = env.clusters[member][5];
    writer = env.clusters[cfg.master][7];
    second_line = tb_mmio_addr(device.socket, 1, 5, 0);
    base.recovery.prepare();
    env.keep_rx[member] = 1'b1;
    set_access_limit(member, 2000, done_set);
    if (!done_set) return;

    reads  = device.mmio_reads;
    writes = device.mmio_writes;
    done   = requester.locks_done;
    base.recovery.device_latencies(1900);
    requester.push_locked(
        base.locked(tb_mmio_addr(device.socket, 1, 4, 60), AttrMmio, AmoAdd, Size8, 128'h0101, '0));
    base.recovery.wait_mmio_read(requester, lock);
    if (lock == null) begin
      env.error($sformatf("%s: the lock issued no MMIO read within 4000 cycles", what));
      base.recovery.device_latencies(0);
      return;
    end

    env.reset_socket(cfg.master, 8);
    reset_at = env.reset_release[cfg.master] - 8;
    written  = base.recovery.issue_mmio_write(writer, second_line);
    base.wait_locks(requester, done + 1, 40000);
    while (!writer.quiet() && env.cycle < reset_at + 40000 && !env.finished) env.wait_cycles(8);
    base.recovery.device_latencies(0);
    env.wait_cycles(500);

    base.recovery.expect_lock_answer(requester, done, RspOk, what);
    if (!lock.values_known || !lock.complete) begin
      env.error($sformatf("%s: the lock never read both lines or never wrote both", what));
      return;
    end
    base.recovery.expect_split_mmio_accesses(device, reads, writes, what);

    // Resume reaches socket 3 only after its last confirming read.
    tail_end  = lock.last_completion;
    resume_at = delivered_at(member, cfg.relay, MsgResume, reset_at);
    if (delivered_at(
            member, cfg.master, MsgResume, reset_at
        ) >= 0 && (resume_at < 0 || delivered_at(
            member, cfg.master, MsgResume, reset_at
        ) < resume_at))
      resume_at = delivered_at(member, cfg.master, MsgResume, reset_at);
    if (resume_at < 0)
      env.error($sformatf("%s: no Resume reached socket %0d after the reset", what, member));
    else if (resume_at <= tail_end)
      env.error($sformatf(
                "%s: Resume reached socket %0d in cycle %0d, before its last confirming read ended in cycle %0d",
                what,
                member,
                resume_at,
                tail_end
                ));
    for (int s = 0; s < cfg.num_sockets; s++) begin
      longint left_at;
      left_at = first_release(s, reset_at);
      if (left_at >= 0 && left_at <= tail_end)
        env.error($sformatf(
                  "%s: socket %0d left the stop in cycle %0d, before the tail ended in cycle %0d",
                  what,
                  s,
                  left_at,
                  tail_end
                  ));
    end
    if (!writer.quiet())
      env.error($sformatf("%s: the write of the master's cluster never completed", what));
    else base.recovery.expect_write_after_lock(lock, device, writer, second_line, written, what);
    $display(
        "%s: reset in cycle %0d, tail ended in cycle %0d, Resume at socket %0d in cycle %0d, relay's InitAck in cycle %0d, init timeout in use %0d",
        what, reset_at, tail_end, member, resume_at, env.model.init_ack_cycle[cfg.relay],
        env.model.init_limit);
    base.recovery.expect_lock_ok(writer, tb_mem_addr(RegionUncached, member, 17, 0), what);
  endtask

  // H2, A LOSS ON THE MEMBER LINK DURING A BURST OF DENY MESSAGES
  // Every cluster of socket 3 asks for the lock with a tenant in deny mode and
  // no tokens. The first Deny is lost on the link from the relay, so the link
  // is out of credits with the other Deny messages queued, and a lock of
  // socket 1 brings a StopReq while it is.
  task deny_burst();
    localparam int unsigned Tenant = 30;
    tb_cluster other;
    tb_lock lock;
    fab_req_t req;
    logic [31:0] status;
    logic [31:0] info;
    bit error;
    int unsigned member;
    int unsigned answers;
    int unsigned other_done;
    int unsigned replays_at_stop;
    int unsigned answered_at_stop;
    int unsigned queued_at_stop;
    int unsigned waited;
    int epoch;
    longint start;
    string what;
    what = "loss on the member link during a burst of Deny";
    member = base.group.relayed_member();
    other = env.clusters[base.group.master_member()][4];

    // The model keeps a denied request waiting until its Deny is delivered,
    // and here those Deny messages wait for a replay. The system master
    // answered them on arrival, so they take no part in the age order.
    env.model.check_age_all_tenants = 1'b0;
    base.recovery.prepare();
    start = env.cycle;

    // an empty deny-mode bucket on the system master
    env.model.frozen_deny[Tenant] = 1'b1;
    env.model.frozen_tokens[Tenant] = 0;
    base.regs.set_buckets(Tenant, 0, 0, 0, 0, 2, 0);
    env.wait_cycles(50);
    base.regs.check_levels(Tenant, what);

    cfg.fault_enable = 1'b1;
    cfg.fault_type = MsgDeny;
    cfg.fault_source = cfg.relay;
    cfg.fault_destination = member;
    cfg.fault_occurrence = 1;
    cfg.fault_duplicate = 1'b0;
    answers = answers_of(member);
    for (int c = 0; c < NumClusters; c++) begin
      req = base.locked(tb_mem_addr(RegionUncached, member, 24 + c, 8), AttrUncached, AmoAdd, Size8,
                        128'h1, '0);
      req.tenant = tenant_t'(Tenant);
      env.clusters[member][c].push_locked(req);
    end
    waited = 0;
    while (env.links[cfg.relay][member].dropped == 0 && waited < 5000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.links[cfg.relay][member].dropped == 0) begin
      env.error($sformatf("%s: no Deny was sent to socket %0d", what, member));
      return;
    end

    // StopReq while the member link waits for its replay
    env.wait_cycles(150);
    other_done = other.locks_done;
    other.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, other.socket, 12, 0), AttrUncached, AmoAdd, Size8, 128'h3, '0));
    wait_granted(other, 4000, lock);
    if (lock == null || !lock.granted) begin
      env.error($sformatf("%s: the lock of socket %0d was never selected", what, other.socket));
      return;
    end
    epoch = lock.epoch;
    while (!(env.model.stop_delivery.exists(
        epoch
    ) && env.model.stop_delivery[epoch][cfg.relay] != 0) && !env.finished)
      env.wait_cycles(1);
    replays_at_stop  = env.model.replays_on_link[cfg.relay][member];
    answered_at_stop = answers_of(member) - answers;
    queued_at_stop   = env.model.relay.down_q[member].size();
    base.wait_locks(other, other_done + 1, 20000);
    for (int c = 0; c < NumClusters; c++) base.wait_locks(env.clusters[member][c], 1, 20000);
    base.recovery.wait_resume(epoch);
    env.wait_cycles(2000);
    $display(
        "%s: StopReq(%0d) at the relay with %0d messages queued for socket %0d, %0d Deny answered, %0d replays on its link",
        what, epoch, queued_at_stop, member, answered_at_stop, replays_at_stop);

    // The case needs the member link stalled when the StopReq came.
    if (replays_at_stop != 0 || answered_at_stop != 0 || queued_at_stop == 0)
      env.error($sformatf(
                "%s: the member link was not waiting for its replay when StopReq(%0d) reached the relay",
                what,
                epoch
                ));
    if (env.model.replays_on_link[cfg.relay][member] == 0)
      env.error($sformatf("%s: the lost Deny was never replayed", what));
    for (int c = 0; c < NumClusters; c++)
      if (env.clusters[member][c].last_lock_rsp.status != RspFaultDeny)
        env.error($sformatf(
                  "%s: cluster %0d.%0d was answered %s, expected RspFaultDeny",
                  what,
                  member,
                  c,
                  env.clusters[member][c].last_lock_rsp.status.name()
                  ));
    base.recovery.expect_lock_answer(other, other_done, RspOk, what);

    // Nothing was lost between the group masters.
    if (env.model.replays_on_link[cfg.master][cfg.relay] != 0 ||
        env.model.replays_on_link[cfg.relay][cfg.master] != 0)
      env.error($sformatf(
                "%s: the link between the group masters replayed %0d messages down and %0d up",
                what,
                env.model.replays_on_link[cfg.master][cfg.relay],
                env.model.replays_on_link[cfg.relay][cfg.master]
                ));
    if (count_sent(
            cfg.master, cfg.relay, MsgInit, start
        ) + count_sent(
            cfg.relay, cfg.master, MsgInit, start
        ) != 0)
      env.error($sformatf("%s: the link between the group masters went down", what));
    if (env.model.relay.faults != 0)
      env.error($sformatf(
                "%s: the relay sent %0d Faults for a lost Deny", what, env.model.relay.faults));
    foreach (env.model.aborted[e])
      env.error(
          $sformatf(
          "%s: epoch %0d ended in an abort with %s", what, e, env.model.abort_cause_of[e].name()));
    base.recovery.apb_access(cfg.master, 1'b0, RegErrStatus, '0, status, error);
    if (!error && status[0]) begin
      base.recovery.apb_access(cfg.master, 1'b0, RegErrInfo, '0, info, error);
      env.error($sformatf(
                "%s: the system master logged cause %0d for socket %0d", what, info[2:0], info[6:4]
                ));
    end
    base.recovery.expect_lock_ok(env.clusters[member][0], tb_mem_addr(RegionUncached, member, 14, 0
                                 ), what);
  endtask

  // H3, A BURST OF LOCKREQ, THEN A RESET OF THE SYSTEM MASTER
  // Every requester of the relayed group asks for the lock. The link between
  // the group masters is slow, so most LockReq messages wait in the relay
  // when the system master is reset. Each faulted request is issued again.
  task lockreq_burst();
    localparam int unsigned MinQueued = 8;
    tb_cluster cluster;
    tb_lock lock;
    int unsigned members[$];
    int unsigned seen[MaxSockets][NumClusters];
    bit served[MaxSockets][NumClusters];
    int unsigned queued;
    int unsigned waited;
    int unsigned pending;
    int unsigned faulted;
    int unsigned served_after;
    int unsigned tenures_at_reset;
    longint reset_at;
    string what;
    what = "burst of LockReq before a reset of the system master";
    for (int s = 0; s < cfg.num_sockets; s++) if (cfg.group_of[s] == 1) members.push_back(s);
    base.recovery.prepare();

    foreach (members[i])
      for (int c = 0; c < NumClusters; c++) begin
        cluster = env.clusters[members[i]][c];
        seen[members[i]][c] = cluster.locks_done;
        served[members[i]][c] = 1'b0;
        cluster.push_locked(base.locked(
                            tb_mem_addr(
                                RegionUncached, members[i], 32 + c, 8
                            ),
                            AttrUncached,
                            AmoAdd,
                            Size8,
                            128'h1,
                            '0
                            ));
      end

    // Reset once the relay holds a good part of the burst
    queued = 0;
    waited = 0;
    while (queued < MinQueued && waited < 3000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      queued = 0;
      foreach (env.model.relay.lockreq_taken[r]) queued += env.model.relay.lockreq_taken[r];
    end
    if (queued < MinQueued)
      env.error($sformatf(
                "%s: only %0d LockReq of socket %0d waited in the relay",
                what,
                queued,
                base.group.relayed_member()
                ));
    tenures_at_reset = env.model.tenures;
    env.reset_socket(cfg.master, 8);
    reset_at = env.reset_release[cfg.master] - 8;

    // Issue each faulted request again until every requester is served
    faulted = 0;
    served_after = 0;
    waited = 0;
    do begin
      env.wait_cycles(1);
      waited++;
      pending = 0;
      foreach (members[i])
      for (int c = 0; c < NumClusters; c++) begin
        cluster = env.clusters[members[i]][c];
        if (cluster.locks_done != seen[members[i]][c]) begin
          seen[members[i]][c] = cluster.locks_done;
          lock = base.recovery.lock_of(cluster);
          case (cluster.last_lock_rsp.status)
            RspOk: begin
              served[members[i]][c] = 1'b1;
              if (lock != null && lock.granted && lock.grant_cycle > reset_at) served_after++;
            end
            RspFaultAbort: begin
              faulted++;
              cluster.push_locked(base.locked(
                                  tb_mem_addr(
                                      RegionUncached, members[i], 32 + c, 8
                                  ),
                                  AttrUncached,
                                  AmoAdd,
                                  Size8,
                                  128'h1,
                                  '0
                                  ));
            end
            default:
            env.error($sformatf(
                      "%s: cluster %0d.%0d was answered %s",
                      what,
                      members[i],
                      c,
                      cluster.last_lock_rsp.status.name()
                      ));
          endcase
        end
        if (!served[members[i]][c]) pending++;
      end
    end while (pending != 0 && waited < 100000 && !env.finished);
    env.wait_cycles(2000);
    $display(
        "%s: %0d LockReq waited in the relay at the reset, %0d requests faulted, %0d tenures after it",
        what, queued, faulted, env.model.tenures - tenures_at_reset);

    if (pending != 0)
      env.error($sformatf("%s: %0d requesters of the group were never served", what, pending));
    if (faulted == 0) env.error($sformatf("%s: the reset faulted no request", what));
    if (env.model.tenures - tenures_at_reset != served_after)
      env.error($sformatf(
                "%s: %0d tenures after the reset served %0d requests",
                what,
                env.model.tenures - tenures_at_reset,
                served_after
                ));
    foreach (env.model.aborted[e])
      env.error($sformatf(
                "%s: epoch %0d after the reset ended in an abort with %s",
                what,
                e,
                env.model.abort_cause_of[e].name()
                ));
  endtask

  // Every stop of the test ends in Resume before the final checks. The last
  // Resume to a relayed member crosses two long links.
  task settle();
    int unsigned waited;
    waited = 0;
    while (env.model.open_epoch >= 0 && waited < 40000 && !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
    env.wait_cycles(1000);
  endtask

  task run_test();
    if (!cfg.grouped) begin
      env.error($sformatf("%s needs a grouped build", cfg.test_name));
      return;
    end
    fork
      watch();
    join_none
    base.group.set_local_timeouts();
    case (cfg.test_name)
      "group_ack_after_abort": ack_after_abort();
      "group_relay_unlock": relay_unlock();
      "group_member_stale": member_stale();
      "group_master_grant": master_grant();
      "group_master_own": master_own();
      "group_init_floor": init_floor();
      "group_deny_burst": deny_burst();
      "group_lockreq_burst": lockreq_burst();
      default: env.error($sformatf("unknown test %s", cfg.test_name));
    endcase
    settle();
  endtask

  function void configure();
    case (cfg.test_name)
      "group_ack_after_abort": begin
        cfg.link_latency_fixed[cfg.master][cfg.relay] = 200;
        cfg.link_latency_fixed[cfg.relay][cfg.master] = 200;
        cfg.max_cycles = 80000;
      end
      "group_relay_unlock": begin
        foreach (cfg.link_latency_fixed[i, j]) cfg.link_latency_fixed[i][j] = 200;
        cfg.device_latency_min = 60;
        cfg.device_latency_max = 80;
        cfg.max_cycles = 100000;
      end
      "group_member_stale": begin
        cfg.link_latency_fixed[cfg.master][cfg.relay] = 200;
        cfg.link_latency_fixed[cfg.relay][cfg.master] = 200;
        for (int s = 0; s < cfg.num_sockets; s++)
        if (cfg.relayed_member(s)) begin
          cfg.link_latency_fixed[s][cfg.relay] = 20;
          cfg.link_latency_fixed[cfg.relay][s] = 20;
        end
        cfg.max_cycles = 80000;
      end
      "group_master_grant", "group_master_own", "group_init_floor": begin
        foreach (cfg.link_latency_fixed[i, j]) cfg.link_latency_fixed[i][j] = 200;
        cfg.max_cycles = 100000;
      end
      "group_deny_burst": cfg.max_cycles = 80000;
      "group_lockreq_burst": begin
        // Two latencies of 200 and the ack interval stay below the default
        // link timeout of 512, as the timer rules require.
        cfg.link_latency_fixed[cfg.master][cfg.relay] = 200;
        cfg.link_latency_fixed[cfg.relay][cfg.master] = 200;
        cfg.max_cycles = 200000;
      end
      default: ;
    endcase
  endfunction
endclass
