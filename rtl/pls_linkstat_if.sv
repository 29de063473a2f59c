// Messenger replay reports and link state.
interface pls_linkstat_if;
  import pls_pkg::*;

  logic replay_valid;  // a message was replayed, or a replayed one delivered
  socket_t replay_socket;
  msg_type_e replay_type;
  epoch_t replay_epoch;
  // A replay round started toward socket s in this cycle, with the type and
  // epoch of the oldest message it sends again, ahead of its queued report
  socket_mask_t round_valid;
  msg_type_e [MaxSockets-1:0] round_type;
  epoch_t [MaxSockets-1:0] round_epoch;
  socket_mask_t link_up;
  socket_mask_t link_down;  // one cycle, the messenger declared an up link down
  // Free entries of the send queue toward each socket, the loopback's full.
  // Only the relay reads them, and a build without it leaves them unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MaxSockets-1:0][SendRoomW-1:0] send_room;
  // Credits of each link left after its queued and unacknowledged messages,
  // the loopback's full
  logic [MaxSockets-1:0][CreditW-1:0] send_credits;
  /* verilator lint_on UNUSEDSIGNAL */

  modport xmsg(
      output replay_valid,
      output replay_socket,
      output replay_type,
      output replay_epoch,
      output round_valid,
      output round_type,
      output round_epoch,
      output link_up,
      output link_down,
      output send_room,
      output send_credits
  );
  modport mon(
      input replay_valid,
      input replay_socket,
      input replay_type,
      input replay_epoch,
      input round_valid,
      input round_type,
      input round_epoch,
      input link_up,
      input link_down,
      input send_room,
      input send_credits
  );
endinterface
