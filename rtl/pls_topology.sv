// Group straps, unit masters, message routing and the relay of one copy.
module pls_topology
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 4
) (
    input logic           clk,
    input logic           rst_n,
    input socket_t        socket_id,
    input socket_t        system_master,
    input group_map_t     socket_group_strap,
    input group_masters_t group_master_strap,
    input link_peers_t    link_peer_strap,
    input timer_cfg_t     timers,
    input logic           exec_idle,

    pls_msg_rx_if.consumer msg_rx,
    pls_linkstat_if.mon linkstat,
    pls_msg_rx_if.xmsg unit_rx,  // msg_rx as the units other than the relay see it
    pls_chan_if.rx unit_tx[NumMsgProducers],  // msg_tx_t from the units
    pls_chan_if.tx msg_tx[NumMsgProducers+1],  // msg_tx_t into the messenger, the relay's last

    output socket_t        local_master,
    output socket_t        link_master,    // the master whose Init the messenger answers
    output logic           relay_active,
    output logic           multi_group,
    output socket_mask_t   children,       // system master's children, own socket included
    output socket_mask_t   relays,         // group masters other than the system master
    output group_map_t     socket_group,
    output group_masters_t group_masters,
    output link_peers_t    link_peers,
    output socket_mask_t   restart_links,
    output logic           hold_init_ack
);

  localparam socket_mask_t AllSockets = socket_mask_t'((1 << NUM_SOCKETS) - 1);

  group_map_t     socket_group_q;
  group_masters_t group_masters_q;
  link_peers_t    link_peers_q;
  logic           own_group;
  socket_t        group_master;
  logic           group_master_here;
  socket_mask_t   members;
  socket_mask_t   master_sockets;  // the group master of every group in use
  socket_mask_t   neighbours;  // sockets on a link of this copy, own included
  group_event_t   group_events;

  // STRAPS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      socket_group_q  <= socket_group_strap;
      group_masters_q <= group_master_strap;
      link_peers_q    <= link_peer_strap;
    end
  end

  // Reset values that depend on the straps see them live
  assign socket_group = rst_n ? socket_group_q : socket_group_strap;
  assign group_masters = rst_n ? group_masters_q : group_master_strap;
  assign link_peers = rst_n ? link_peers_q : link_peer_strap;

  // MASTERS
  // Straps that name a single group leave the copy as without groups,
  // whatever its group master strap says.
  assign multi_group = (socket_group & AllSockets) != '0 &&
      (socket_group & AllSockets) != AllSockets;
  assign own_group = socket_group[socket_id];
  assign group_master = multi_group ? group_masters[own_group] : system_master;
  assign group_master_here = group_master == socket_id;

  always_comb begin
    members = '0;
    children = '0;
    master_sockets = '0;
    for (int unsigned s = 0; s < NUM_SOCKETS; s++) begin
      members[s]  = !multi_group || socket_group[s] == own_group;
      children[s] = !multi_group || socket_group[s] == socket_group[system_master];
      if (multi_group) master_sockets[group_masters[socket_group[s]]] = 1'b1;
    end
    children = children | master_sockets;
  end

  assign relays = multi_group ? master_sockets & ~(socket_mask_t'(1) << system_master) : '0;
  assign neighbours = group_master_here ? members | master_sockets : members;

  assign local_master = group_master;
  assign link_master = group_master_here ? system_master : group_master;
  assign relay_active = group_master_here && socket_id != system_master;

  // RECEIVE
  // An active relay's own units see the system master's messages only as
  // the relay's copies on the loopback. The units hear nothing from a socket
  // without a link of its own, since such a link carries only Init and
  // InitAck. On the system master a relayed member's LockReq is moved from its
  // relay's index to that of its own socket, which the arbiter's slots follow.
  logic      [MaxSockets-1:0] rx_valid;
  lock_msg_t [MaxSockets-1:0] rx_msg;
  logic      [MaxSockets-1:0] rx_replayed;
  logic                       system_master_here;

  assign system_master_here = multi_group && socket_id == system_master;

  always_comb begin
    rx_valid    = msg_rx.valid & neighbours;
    rx_msg      = msg_rx.msg;
    rx_replayed = msg_rx.replayed;
    if (relay_active) rx_valid[system_master] = 1'b0;

    for (int unsigned s = 0; s < NUM_SOCKETS; s++) begin
      automatic socket_t requester_socket = msg_rx.msg[s].requester[RequesterW-1-:SocketW];
      if (system_master_here && relays[s] && msg_rx.valid[s] &&
          msg_rx.msg[s].mtype == MsgLockReq && !neighbours[requester_socket] &&
          group_masters[socket_group[requester_socket]] == socket_t'(s)) begin
        rx_valid[s] = 1'b0;
        rx_valid[requester_socket] = 1'b1;
        rx_msg[requester_socket] = msg_rx.msg[s];
        rx_replayed[requester_socket] = msg_rx.replayed[s];
      end
    end
  end

  assign unit_rx.valid    = rx_valid;
  assign unit_rx.msg      = rx_msg;
  assign unit_rx.replayed = rx_replayed & rx_valid;

  // ROUTING
  // A message for a socket without a link of its own goes to that socket's
  // group master, so the system master reaches a relayed member through its
  // relay.
  for (genvar p = 0; p < NumMsgProducers; p++) begin : g_route
    msg_tx_t flit;

    always_comb begin
      flit = unit_tx[p].flit;
      flit.dst = unit_tx[p].flit.dst & neighbours;
      for (int unsigned s = 0; s < NUM_SOCKETS; s++) begin
        if (unit_tx[p].flit.dst[s] && !neighbours[s]) begin
          flit.dst[group_masters[socket_group[s]]] = 1'b1;
        end
      end
    end

    assign msg_tx[p].valid  = unit_tx[p].valid;
    assign msg_tx[p].flit   = flit;
    assign unit_tx[p].ready = msg_tx[p].ready;
  end

  // RELAY
  pls_group #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_group (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id),
      .system_master(system_master),
      .members      (members),
      .active       (relay_active),
      .timers       (timers),
      .msg_rx       (msg_rx),
      .linkstat     (linkstat),
      .msg_tx       (msg_tx[NumMsgProducers]),
      .exec_idle    (exec_idle),
      .restart_links(restart_links),
      .hold_init_ack(hold_init_ack),
      .events       (group_events)
  );

  // The relay's counters have no register yet
  logic unused_group;
  assign unused_group = ^group_events;

endmodule
