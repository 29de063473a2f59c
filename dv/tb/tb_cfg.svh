// ADDRESS MAP
// addr[41:40] region, addr[37:36] socket (addr[38:36] at eight sockets), addr[7:6] home slice of a memory line,
// addr[17:16] root port and addr[15:0] register offset of an MMIO address.
localparam int unsigned RegionLsb = 40;
localparam int unsigned SocketLsb = 36;
localparam int unsigned RootPortLsb = 16;
localparam int unsigned RegionCacheable = 0;
localparam int unsigned RegionUncached = 1;
localparam int unsigned RegionMmio = 2;
localparam int unsigned MmioLines = 1024;
localparam int unsigned RegReadClear = 1008;  // register line cleared by a read
localparam int unsigned RegFifo = 1009;  // register line that pops on a read
localparam int unsigned DmaLineBase = 4096;  // DMA buffers, above the cluster pools

function automatic int unsigned tb_region(paddr_t addr);
  return int'(addr[RegionLsb+:2]);
endfunction

function automatic int unsigned tb_socket_of(paddr_t addr);
  return int'(addr[SocketLsb+:SocketW]);
endfunction

function automatic int unsigned tb_slice_of(paddr_t addr);
  return int'(addr[LineOffsetW+:2]);
endfunction

function automatic int unsigned tb_root_port_of(paddr_t addr);
  return int'(addr[RootPortLsb+:2]);
endfunction

function automatic int unsigned tb_reg_line_of(paddr_t addr);
  return int'(addr[LineOffsetW+:10]);
endfunction

function automatic paddr_t tb_mem_addr(int unsigned region, int unsigned socket,
                                       int unsigned line_index, int unsigned offset);
  paddr_t addr;
  addr = '0;
  addr[RegionLsb+:2] = 2'(region);
  addr[SocketLsb+:SocketW] = SocketW'(socket);
  addr[LineOffsetW+:28] = 28'(line_index);
  addr[LineOffsetW-1:0] = 6'(offset);
  return addr;
endfunction

function automatic paddr_t tb_mmio_addr(int unsigned socket, int unsigned root_port,
                                        int unsigned reg_line, int unsigned offset);
  paddr_t addr;
  addr = '0;
  addr[RegionLsb+:2] = 2'(RegionMmio);
  addr[SocketLsb+:SocketW] = SocketW'(socket);
  addr[RootPortLsb+:2] = 2'(root_port);
  addr[LineOffsetW+:10] = 10'(reg_line);
  addr[LineOffsetW-1:0] = 6'(offset);
  return addr;
endfunction

function automatic mem_attr_e tb_attr_of(paddr_t addr);
  case (tb_region(
      addr
  ))
    RegionCacheable: return AttrWriteBack;
    RegionUncached: return AttrUncached;
    default: return AttrMmio;
  endcase
endfunction

function automatic bit tb_attr_defined(mem_attr_e attr);
  return attr inside {AttrWriteBack, AttrUncached, AttrMmio};
endfunction

function automatic line_addr_t tb_line_of(paddr_t addr);
  return addr[PaW-1:LineOffsetW];
endfunction

function automatic paddr_t tb_line_base(line_addr_t line);
  return {line, 6'd0};
endfunction

// TEST CONFIGURATION
class tb_cfg;
  int unsigned num_sockets;
  int unsigned master;
  string test_name;
  longint max_cycles = 200000;
  bit reg_enable = 1'b1;  // build option of the copies

  // latencies in cycles
  int unsigned link_latency_min = 20;
  int unsigned link_latency_max = 40;
  int unsigned link_latency_fixed[MaxSockets][MaxSockets];  // zero when random
  int unsigned fabric_latency_min = 1;
  int unsigned fabric_latency_max = 6;
  int unsigned home_latency_min = 4;
  int unsigned home_latency_max = 24;
  int unsigned device_latency_min = 4;
  int unsigned device_latency_max = 40;
  bit remote_adds_link = 1'b1;

  // backpressure, percent of cycles
  int unsigned ready_pct = 70;
  int unsigned valid_gap_pct = 20;

  // cluster traffic, per mille per cycle and per cluster
  int unsigned traffic_permille = 0;
  int unsigned lock_permille = 0;
  int unsigned active_sockets_mask = 4'hf;
  int unsigned active_clusters = NumClusters;
  int unsigned weight_load = 30;
  int unsigned weight_store = 30;
  int unsigned weight_uc_read = 8;
  int unsigned weight_uc_write = 8;
  int unsigned weight_mmio_read = 6;
  int unsigned weight_mmio_write = 6;
  int unsigned weight_atomic = 4;
  int unsigned cache_lines = 6;
  int unsigned wb_depth = 4;
  int unsigned max_outstanding = 8;
  int unsigned cacheable_pool = 24;  // lines per socket
  int unsigned uncached_pool = 8;
  int unsigned mmio_pool = 4;  // plain registers per root port
  bit lock_mmio = 1'b1;
  bit lock_split = 1'b1;
  int unsigned lock_tenants = NumTenants;  // random locks use tenants 0 to this minus one
  bit remote_traffic = 1'b1;

  // root ports, per mille per cycle
  int unsigned dma_permille = 0;
  int unsigned dma_read_pct = 30;
  bit strict_posted = 1'b0;  // completion waits for every earlier posted write
  bit device_hold_cpl = 1'b0;

  // home
  bit far_enable = 1'b1;  // the copies carry the far-atomics engine
  int unsigned far_probe_pct = 0;  // the home's own access to a held far line, per cycle
  int unsigned far_poison_permille = 0;  // a far line goes bad between chains
  int unsigned far_scrub_permille = 0;  // the home rewrites a far line between chains
  int unsigned rmw_write_latency = 0;  // home latency of executor writes, when not zero
  int unsigned rmw_mmio_latency = 0;  // device latency of executor reads with bytes, when not zero
  int unsigned rmw_confirm_latency = 0;  // device latency of zero-length executor reads
  int unsigned rmw_post_latency = 0;  // device holds executor MMIO writes this long, when not zero
  bit rmw_mmio_dead = 1'b0;  // the device never completes an executor read with bytes
  int unsigned flush_timeout = 4096;  // master's flush watchdog, the register's reset value
  int unsigned dir_capacity = 12;
  int unsigned scrub_permille = 2;
  int unsigned stop_ack_delay_max = 6;
  int unsigned completion_timeout = 8192;  // fabric answers a request its reset target dropped
  bit owed_random = 1'b0;  // that answer at a random cycle of its window, not at the end
  int unsigned stop_timeout = 4096;  // master's stop watchdog, the register's reset value

  // link faults
  bit fault_enable = 1'b0;
  int unsigned fault_source = 0;
  int unsigned fault_destination = 1;
  msg_type_e fault_type;
  int unsigned fault_occurrence = 1;
  bit fault_duplicate = 1'b0;

  // every flit lost on one direction of a link
  bit link_cut[MaxSockets][MaxSockets];
  // every message lost, acknowledgements kept
  bit message_cut[MaxSockets][MaxSockets];

  // acknowledgements lost on one link
  bit ack_drop = 1'b0;
  int unsigned ack_drop_source = 1;
  int unsigned ack_drop_destination = 0;

  // GROUPS
  // One group is the system of a default build. A grouped build has two, the
  // system master's and one relayed group whose master runs the relay.
  bit grouped = 1'b0;
  int unsigned group_of[MaxSockets];
  int unsigned group_master[MaxGroups];
  int unsigned relay = 0;  // group master of the relayed group

  function new(int unsigned num_sockets, int unsigned master, string test_name);
    this.num_sockets = num_sockets;
    this.master = master;
    this.test_name = test_name;
    foreach (link_latency_fixed[i, j]) link_latency_fixed[i][j] = 0;
    foreach (link_cut[i, j]) link_cut[i][j] = 1'b0;
    foreach (message_cut[i, j]) message_cut[i][j] = 1'b0;
    foreach (group_of[i]) group_of[i] = 0;
    foreach (group_master[g]) group_master[g] = master;
  endfunction

  // Two groups of equal size, the system master's group holding the lower
  // half of the sockets
  function void set_groups();
    grouped = 1'b1;
    master  = 0;
    relay   = num_sockets / 2;
    foreach (group_of[s]) group_of[s] = s >= relay ? 1 : 0;
    group_master[0] = 0;
    group_master[1] = relay;
  endfunction

  // Socket whose messages a socket answers: its group master, or the system
  // master for a group master
  function int unsigned up_of(int unsigned socket);
    if (socket == group_master[group_of[socket]]) return master;
    return group_master[group_of[socket]];
  endfunction

  // Sockets that the system master addresses directly
  function bit is_child(int unsigned socket);
    return socket != master && socket < num_sockets && up_of(socket) == master;
  endfunction

  function bit is_relay(int unsigned socket);
    return grouped && socket == relay;
  endfunction

  // Members of the relayed group other than the relay's own socket
  function bit relayed_member(int unsigned socket);
    return grouped && socket < num_sockets && group_of[socket] == 1 && socket != relay;
  endfunction

  function bit in_group_of(int unsigned socket, int unsigned group_socket);
    return group_of[socket] == group_of[group_socket];
  endfunction

  // Sockets that exchange lock messages: the members of one group, and the
  // group masters
  function bit neighbours(int unsigned source, int unsigned destination);
    if (source == destination || source >= num_sockets || destination >= num_sockets) return 1'b0;
    if (!grouped) return 1'b1;
    if (group_of[source] == group_of[destination]) return 1'b1;
    return source == group_master[group_of[source]] &&
        destination == group_master[group_of[destination]];
  endfunction

  // A four-socket build with groups starts a link on every port, so every
  // pair is joined there, and a link between sockets that are not neighbours
  // carries only Init, InitAck and acknowledgements.
  function bit linked(int unsigned source, int unsigned destination);
    if (num_sockets <= MaxGroupSockets)
      return source != destination && source < num_sockets && destination < num_sockets;
    return neighbours(source, destination);
  endfunction

  function int unsigned link_ports();
    return num_sockets > MaxGroupSockets ? MaxLinks : num_sockets;
  endfunction

  // Link port of a socket toward a peer. Up to four sockets the ports are
  // indexed by socket. Above that the group's other members come first in
  // socket order, then the other group's master.
  function int port_of(int unsigned socket, int unsigned peer);
    int port;
    if (!linked(socket, peer)) return -1;
    if (num_sockets <= MaxGroupSockets) return int'(peer);
    port = 0;
    for (int s = 0; s < num_sockets; s++) begin
      if (s == socket || !linked(socket, s)) continue;
      if (group_of[s] != group_of[socket]) continue;
      if (s == peer) return port;
      port++;
    end
    return port;
  endfunction
endclass
