// Stop, drain and flush handshake between the local stop controller and one agent.
interface pls_stop_if;
  logic stop;  // hold new traffic and drain
  logic ack;  // stopped and drained, held until stop falls
  logic flush;  // forward held posted writes
  logic flush_done;  // nothing held and nothing forwarded outstanding
  logic debt;  // a completion passed held posted writes in this stop

  modport ctrl(output stop, output flush, input ack, input flush_done, input debt);
  modport agent(input stop, input flush, output ack, output flush_done, output debt);
  modport mon(input stop, input flush, input ack, input flush_done, input debt);
endinterface
