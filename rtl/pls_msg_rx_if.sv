// Lock messages delivered by the messenger, one per source socket per cycle.
interface pls_msg_rx_if;
  import pls_pkg::*;

  logic [MaxSockets-1:0] valid;
  lock_msg_t [MaxSockets-1:0] msg;
  logic [MaxSockets-1:0] replayed;  // the delivered message is a replay, reported in this cycle

  modport xmsg(output valid, output msg, output replayed);
  modport consumer(input valid, input msg, input replayed);
endinterface
