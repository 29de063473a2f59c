// Local stop state watched by the recovery unit, and its release on timeout.
interface pls_localwd_if;
  import pls_pkg::*;

  logic                     stopped;  // agents held since StopReq or reset
  logic [NumStopAgents-1:0] agent_ack;
  logic                     release_agents;

  modport local_ctrl(output stopped, output agent_ack, input release_agents);
  modport ras(input stopped, input agent_ack, output release_agents);
endinterface
