// Local stop state watched by the recovery unit, and its release on timeout.
interface pls_localwd_if;
  import pls_pkg::*;

  logic                     stopped;  // agents held since StopReq or reset
  logic [NumStopAgents-1:0] agent_ack;
  logic                     init_taken;  // the master's Init, taken in this cycle
  logic                     release_agents;

  modport local_ctrl(output stopped, output agent_ack, output init_taken, input release_agents);
  modport ras(input stopped, input agent_ack, input init_taken, output release_agents);
endinterface
