`timescale 1ns / 1ps

module tb_pls_topology;
  import pls_pkg::*;

  localparam int unsigned NumSockets = 8;
  localparam int unsigned Configs = 40;  // strap sets per test
  localparam int unsigned Routes = 200;  // messages per strap set and copy

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT
  socket_t        socket_id = '0;
  socket_t        system_master = '0;
  group_map_t     socket_group_strap = '0;
  group_masters_t group_master_strap = '0;
  link_peers_t    link_peer_strap = '0;

  socket_t        local_master;
  socket_t        link_master;
  logic           relay_active;
  logic           multi_group;
  socket_mask_t   children;
  socket_mask_t   relays;
  group_map_t     socket_group;
  group_masters_t group_masters;
  link_peers_t    link_peers;
  socket_mask_t   restart_links;
  logic           hold_init_ack;

  pls_msg_rx_if msg_rx ();
  pls_msg_rx_if unit_rx ();
  pls_linkstat_if linkstat ();
  pls_chan_if #(.T(msg_tx_t)) unit_tx[NumMsgProducers] ();
  pls_chan_if #(.T(msg_tx_t)) msg_tx[NumMsgProducers+1] ();

  logic    [NumMsgProducers-1:0] unit_valid;
  msg_tx_t [NumMsgProducers-1:0] unit_flit;
  logic    [NumMsgProducers-1:0] xmsg_ready;
  logic    [NumMsgProducers-1:0] unit_ready;
  logic    [NumMsgProducers-1:0] xmsg_valid;
  msg_tx_t [NumMsgProducers-1:0] xmsg_flit;

  for (genvar p = 0; p < NumMsgProducers; p++) begin : g_port
    assign unit_tx[p].valid = unit_valid[p];
    assign unit_tx[p].flit = unit_flit[p];
    assign unit_ready[p] = unit_tx[p].ready;
    assign xmsg_valid[p] = msg_tx[p].valid;
    assign xmsg_flit[p] = msg_tx[p].flit;
    assign msg_tx[p].ready = xmsg_ready[p];
  end

  assign msg_tx[NumMsgProducers].ready = 1'b1;

  assign linkstat.replay_valid = 1'b0;
  assign linkstat.replay_socket = '0;
  assign linkstat.replay_type = MsgLockReq;
  assign linkstat.replay_epoch = '0;
  assign linkstat.round_valid = '0;
  assign linkstat.round_type = '{default: MsgLockReq};
  assign linkstat.round_epoch = '0;
  assign linkstat.link_up = '1;
  assign linkstat.link_down = '0;
  assign linkstat.send_room = '1;
  assign linkstat.send_credits = '1;

  pls_topology #(
      .NUM_SOCKETS(NumSockets)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .socket_id         (socket_id),
      .system_master     (system_master),
      .socket_group_strap(socket_group_strap),
      .group_master_strap(group_master_strap),
      .link_peer_strap   (link_peer_strap),
      .timers            (TimerCfgDefault),
      .exec_idle         (1'b1),
      .msg_rx            (msg_rx),
      .linkstat          (linkstat),
      .unit_rx           (unit_rx),
      .unit_tx           (unit_tx),
      .msg_tx            (msg_tx),
      .local_master      (local_master),
      .link_master       (link_master),
      .relay_active      (relay_active),
      .multi_group       (multi_group),
      .children          (children),
      .relays            (relays),
      .socket_group      (socket_group),
      .group_masters     (group_masters),
      .link_peers        (link_peers),
      .restart_links     (restart_links),
      .hold_init_ack     (hold_init_ack)
  );

  // REFERENCE MODEL
  // A socket reaches another directly when both are in one group, or when
  // both lead their groups.
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic bit both_groups(group_map_t map);
    bit seen0 = 0;
    bit seen1 = 0;
    for (int s = 0; s < NumSockets; s++) begin
      if (map[s]) seen1 = 1;
      else seen0 = 1;
    end
    return seen0 && seen1;
  endfunction

  function automatic bit leads(int s, group_map_t map, group_masters_t masters);
    return socket_t'(s) == masters[map[s]];
  endfunction

  function automatic bit direct(int from, int to, group_map_t map, group_masters_t masters);
    if (!both_groups(map)) return 1;
    if (map[from] == map[to]) return 1;
    return leads(from, map, masters) && leads(to, map, masters);
  endfunction

  task automatic expect_equal(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      errors++;
      if (errors <= 10) begin
        $display(
            "ERROR: socket %0d, %s is %0h, expected %0h (groups %b, masters %0d %0d, system %0d)",
            socket_id, what, got, want, socket_group_strap, group_master_strap[0],
            group_master_strap[1], system_master);
      end
    end
  endtask

  // STRAP SETS
  // Two groups hold every socket and each group names one of its own members
  // as master. The system master is one of the two group masters.
  task automatic draw_straps(bit single);
    int g0;
    int g1;
    do begin
      socket_group_strap = group_map_t'($urandom);
    end while (!single && !both_groups(
        socket_group_strap
    ));
    if (single) socket_group_strap = $urandom_range(0, 1) ? '1 : '0;
    do g0 = $urandom_range(0, NumSockets - 1); while (!single && socket_group_strap[g0] != 1'b0);
    do g1 = $urandom_range(0, NumSockets - 1); while (!single && socket_group_strap[g1] != 1'b1);
    group_master_strap[0] = socket_t'(g0);
    group_master_strap[1] = socket_t'(g1);
    if (single) system_master = socket_t'($urandom_range(0, NumSockets - 1));
    else system_master = $urandom_range(0, 1) ? socket_t'(g1) : socket_t'(g0);
    for (int l = 0; l < MaxLinks; l++) link_peer_strap[l] = socket_t'($urandom);
  endtask

  task automatic restart_copy(int socket);
    rst_n = 1'b0;
    socket_id = socket_t'(socket);
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
  endtask

  // CHECKS
  task automatic check_masters();
    group_map_t map = socket_group_strap;
    group_masters_t masters = group_master_strap;
    int me = int'(socket_id);
    bit two = both_groups(map);
    int mine = two ? int'(masters[map[me]]) : int'(system_master);
    socket_mask_t want_children = '0;
    socket_mask_t want_relays = '0;

    for (int s = 0; s < NumSockets; s++) begin
      if (direct(int'(system_master), s, map, masters)) want_children[s] = 1'b1;
      if (two && leads(s, map, masters) && socket_t'(s) != system_master) want_relays[s] = 1'b1;
    end

    expect_equal("multi_group", multi_group, two);
    expect_equal("local_master", local_master, mine);
    expect_equal("link_master", link_master, mine == me ? int'(system_master) : mine);
    expect_equal("relay_active", relay_active, mine == me && me != int'(system_master));
    expect_equal("children", children, want_children);
    expect_equal("relays", relays, want_relays);
    expect_equal("link_peers", link_peers, link_peer_strap);
  endtask

  // A copy's units hear the sockets it reaches directly. The system master
  // hears a relayed member's LockReq at the member's own index.
  task automatic check_filter();
    group_map_t map = socket_group_strap;
    group_masters_t masters = group_master_strap;
    int me = int'(socket_id);
    bit two = both_groups(map);

    for (int n = 0; n < Routes; n++) begin
      socket_mask_t valid = socket_mask_t'($urandom);
      socket_mask_t replayed = socket_mask_t'($urandom);
      socket_mask_t want = '0;
      socket_mask_t want_replayed;
      lock_msg_t [MaxSockets-1:0] msgs;
      lock_msg_t [MaxSockets-1:0] want_msg;

      for (int s = 0; s < NumSockets; s++) begin
        msgs[s] = lock_msg_t'({$urandom, $urandom, $urandom});
        if ($urandom_range(0, 1)) msgs[s].mtype = MsgLockReq;
      end
      want_msg = msgs;
      want_replayed = replayed;
      for (int s = 0; s < NumSockets; s++) begin
        if (valid[s] && direct(me, s, map, masters)) want[s] = 1'b1;
      end
      if (relay_active) want[system_master] = 1'b0;
      for (int s = 0; s < NumSockets; s++) begin
        int member = int'(msgs[s].requester[RequesterW-1-:SocketW]);
        if (two && me == int'(system_master) && valid[s] && msgs[s].mtype == MsgLockReq &&
            socket_t'(s) != system_master && leads(
                s, map, masters
            ) && map[member] == map[s] && !direct(
                me, member, map, masters
            )) begin
          want[s] = 1'b0;
          want[member] = 1'b1;
          want_msg[member] = msgs[s];
          want_replayed[member] = replayed[s];
        end
      end

      msg_rx.valid    = valid;
      msg_rx.msg      = msgs;
      msg_rx.replayed = replayed;
      #0.1;
      expect_equal("unit_rx.valid", unit_rx.valid, want);
      expect_equal("unit_rx.replayed", unit_rx.replayed, want & want_replayed);
      for (int s = 0; s < NumSockets; s++) begin
        if (want[s])
          expect_equal($sformatf("unit_rx.msg[%0d] as sent", s), unit_rx.msg[s] == want_msg[s], 1);
      end
    end
    msg_rx.valid = '0;
  endtask

  task automatic check_routes();
    group_map_t map = socket_group_strap;
    group_masters_t masters = group_master_strap;
    for (int n = 0; n < Routes; n++) begin
      int p = $urandom_range(0, NumMsgProducers - 1);
      msg_tx_t flit;
      socket_mask_t want = '0;
      flit.msg = lock_msg_t'({$urandom, $urandom});
      flit.dst = socket_mask_t'($urandom);
      for (int s = 0; s < NumSockets; s++) begin
        if (flit.dst[s]) begin
          if (direct(int'(socket_id), s, map, masters)) want[s] = 1'b1;
          else want[masters[map[s]]] = 1'b1;
        end
      end
      unit_valid   = NumMsgProducers'($urandom);
      xmsg_ready   = NumMsgProducers'($urandom);
      unit_flit[p] = flit;
      #0.1;
      expect_equal("routed dst", xmsg_flit[p].dst, want);
      expect_equal("message", xmsg_flit[p].msg, flit.msg);
      expect_equal("valid", xmsg_valid, unit_valid);
      expect_equal("ready", unit_ready, xmsg_ready);
      @(posedge clk);
    end
  endtask

  // The straps are sampled in reset only
  task automatic check_held();
    socket_mask_t held_children = children;
    socket_t held_master = local_master;
    link_peers_t held_peers = link_peers;
    socket_group_strap = ~socket_group_strap;
    group_master_strap = {group_master_strap[0], group_master_strap[1]};
    link_peer_strap = ~link_peer_strap;
    repeat (2) @(posedge clk);
    expect_equal("children after reset", children, held_children);
    expect_equal("local_master after reset", local_master, held_master);
    expect_equal("link_peers after reset", link_peers, held_peers);
  endtask

  // TESTS
  string test_name = "masters";
  int unsigned seed = 1;

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    msg_rx.valid = '0;
    msg_rx.msg = '0;
    msg_rx.replayed = '0;
    unit_valid = '0;
    unit_flit = '0;
    xmsg_ready = '0;

    for (int c = 0; c < Configs; c++) begin
      draw_straps(test_name == "single");
      for (int s = 0; s < NumSockets; s++) begin
        restart_copy(s);
        case (test_name)
          "masters", "single": begin
            check_masters();
            check_filter();
          end
          "route": check_routes();
          "held":  check_held();
          default: begin
            $display("RESULT FAIL: unknown test %s", test_name);
            $finish;
          end
        endcase
      end
    end

    if (errors == 0 && checks > 0) $display("RESULT PASS: %0d checks", checks);
    else $display("RESULT FAIL: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
