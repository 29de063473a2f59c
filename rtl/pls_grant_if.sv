// Arbiter pick offered to the sequencer, and slot drops for lost sockets.
interface pls_grant_if;
  import pls_pkg::*;

  logic        pick_valid;
  requester_t  pick_requester;
  tenant_t     pick_tenant;
  lock_class_e pick_class;
  logic        take;  // pick accepted as the next holder
  logic        drop_valid;  // forget every request of drop_socket
  socket_t     drop_socket;

  modport arb(
      output pick_valid,
      output pick_requester,
      output pick_tenant,
      output pick_class,
      input take,
      input drop_valid,
      input drop_socket
  );
  modport seq(
      input pick_valid,
      input pick_requester,
      input pick_tenant,
      input pick_class,
      output take,
      output drop_valid,
      output drop_socket
  );
endinterface
