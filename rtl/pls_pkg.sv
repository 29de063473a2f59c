// Shared widths, fabric flits, lock messages and configuration of the lock unit.
package pls_pkg;

  // SYSTEM SIZES
`ifdef PLS_MAX_SOCKETS
  localparam int unsigned MaxSockets = `PLS_MAX_SOCKETS;  // 4 or 8
`else
  localparam int unsigned MaxSockets = 4;
`endif
  localparam int unsigned SocketW = $clog2(MaxSockets);
  // A layout alone may build the intake with fewer cluster ports
`ifdef PLS_CLUSTERS
  localparam int unsigned NumClusters = `PLS_CLUSTERS;
`else
  localparam int unsigned NumClusters = 16;
`endif
  localparam int unsigned NumRootPorts = 4;
  localparam int unsigned NumHomeSlices = 4;
  localparam int unsigned NumStopAgents = NumClusters + NumRootPorts + NumHomeSlices;
  localparam int unsigned ClusterW = 4;
  localparam int unsigned RequesterW = SocketW + ClusterW;
  localparam int unsigned NumRequesters = MaxSockets * NumClusters;
  localparam int unsigned TenantW = 6;
  localparam int unsigned NumTenants = 1 << TenantW;

  // Local agent numbers within one socket
  localparam int unsigned AgentW = 5;
  localparam int unsigned AgentClusterBase = 0;
  localparam int unsigned AgentRootPortBase = 16;
  localparam int unsigned AgentHomeBase = 20;
  localparam int unsigned AgentRmw = 24;
  localparam int unsigned AgentFarBase = 25;
  localparam int unsigned NodeW = SocketW + AgentW;  // socket and local agent

  // ADDRESSES AND DATA
  localparam int unsigned PaW = 52;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineW = LineBytes * 8;
  localparam int unsigned LineOffsetW = 6;
  localparam int unsigned LineAddrW = PaW - LineOffsetW;
  localparam int unsigned PageOffsetW = 12;
  localparam int unsigned PageNumW = PaW - PageOffsetW;
  localparam int unsigned OperandBytes = 16;
  localparam int unsigned OperandW = OperandBytes * 8;
  localparam int unsigned TagW = 6;
  localparam int unsigned NumTags = 1 << TagW;
  localparam int unsigned StampW = 16;

  // LOCK PROTOCOL
  localparam int unsigned EpochW = 8;
  localparam int unsigned SeqW = 8;
  localparam int unsigned ReplayDepth = 8;
  localparam int unsigned TimerW = 20;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned QuiesceCountW = 24;
  localparam int unsigned AccessLimitMax = 2048;  // hardware maximum of the MMIO access limit
  localparam int unsigned TailAccesses = 6;  // timed accesses after the commit of an MMIO pair
  localparam int unsigned HoldLimitMax = 16384;  // hardware maximum of the hold limit and deadline

  typedef logic [SocketW-1:0] socket_t;
  typedef logic [MaxSockets-1:0] socket_mask_t;
  typedef logic [ClusterW-1:0] cluster_t;
  typedef logic [RequesterW-1:0] requester_t;
  typedef logic [TenantW-1:0] tenant_t;
  typedef logic [AgentW-1:0] agent_t;
  typedef logic [PaW-1:0] paddr_t;
  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [PageNumW-1:0] page_num_t;
  typedef logic [LineW-1:0] line_t;
  typedef logic [LineBytes-1:0] line_be_t;
  typedef logic [OperandW-1:0] operand_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [StampW-1:0] stamp_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [TimerW-1:0] timer_t;
  typedef logic [QuiesceCountW-1:0] qcount_t;

  // A node names one agent in the whole system
  typedef struct packed {
    socket_t socket;
    agent_t  agent;
  } node_t;

  // FABRIC OPCODES
  typedef enum logic [3:0] {
    OpReadShared   = 4'd0,  // cacheable read, shared copy
    OpReadUnique   = 4'd1,  // cacheable read for ownership
    OpReadNoSnoop  = 4'd2,  // uncacheable or MMIO read of the enabled bytes
    OpWriteNoSnoop = 4'd3,  // uncacheable or MMIO partial write
    OpWriteUnique  = 4'd4,  // coherent partial write
    OpWriteBack    = 4'd5,  // dirty full-line eviction, writeback channel only
    OpEvict        = 4'd6,  // clean eviction, writeback channel only
    OpAtomic       = 4'd7,  // far atomic, executed at the home slice
    OpLocked       = 4'd8   // locked read-modify-write, diverted to the intake
  } fab_op_e;

  typedef enum logic [1:0] {
    AttrWriteBack = 2'd0,  // cacheable memory
    AttrUncached  = 2'd1,  // uncacheable memory
    AttrMmio      = 2'd2   // device space behind a root port
  } mem_attr_e;

  typedef enum logic [3:0] {
    AmoAdd  = 4'd0,
    AmoAnd  = 4'd1,
    AmoOr   = 4'd2,
    AmoXor  = 4'd3,
    AmoSmin = 4'd4,
    AmoSmax = 4'd5,
    AmoUmin = 4'd6,
    AmoUmax = 4'd7,
    AmoSwap = 4'd8,
    AmoCas  = 4'd9
  } amo_op_e;

  // Operand size as log2 of the byte count: 1, 2, 4, 8 or 16 bytes
  typedef enum logic [2:0] {
    Size1  = 3'd0,
    Size2  = 3'd1,
    Size4  = 3'd2,
    Size8  = 3'd3,
    Size16 = 3'd4
  } amo_size_e;

  typedef enum logic [2:0] {
    RspOk          = 3'd0,
    RspError       = 3'd1,  // malformed or not a bus lock
    RspFaultTrap   = 3'd2,  // tenant policy trap
    RspFaultAbort  = 3'd3,  // lock aborted before its write
    RspFaultPoison = 3'd4,  // poisoned data, or split write torn by an abort
    RspFaultDeny   = 3'd5,  // tenant budget exhausted in deny mode
    RspUnsupported = 3'd6   // far atomics left out of the build
  } rsp_status_e;

  typedef enum logic {
    DataRead  = 1'b0,  // read completion to a requester
    DataSnoop = 1'b1   // snoop response carrying a dirty line
  } data_kind_e;

  typedef enum logic [1:0] {
    SnpInvalidate = 2'd0,
    SnpShared     = 2'd1
  } snp_op_e;

  // FABRIC FLITS
  // Writes carry their line in the request, so a gated request never leaves
  // a stray data flit in the fabric.
  typedef struct packed {
    fab_op_e   op;
    mem_attr_e attr;
    mem_attr_e attr_hi;  // attribute of the second page of a page-split lock
    paddr_t    addr;
    node_t     src;
    tag_t      tag;
    line_be_t  byte_en;
    line_t     data;
    logic      poison;
    amo_op_e   amo;
    amo_size_e size;
    operand_t  operand;
    operand_t  compare;
    tenant_t   tenant;
    page_num_t page_hi;  // physical page of the bytes past the 4 KB boundary
  } fab_req_t;

  typedef struct packed {
    node_t       dst;
    node_t       src;
    tag_t        tag;
    rsp_status_e status;
    operand_t    result;
  } fab_rsp_t;

  typedef struct packed {
    data_kind_e kind;
    node_t      dst;
    node_t      src;
    tag_t       tag;
    line_t      data;
    line_be_t   byte_en;
    logic       poison;
    logic       debt;     // lock's MMIO completion passed held posted writes
  } fab_data_t;

  typedef struct packed {
    snp_op_e    op;
    line_addr_t line;
    node_t      src;
    tag_t       tag;
  } fab_snp_t;

  // ROOT-PORT TRANSFERS
  // One format for the three PCIe classes in both directions
  typedef struct packed {
    stamp_t   stamp;    // inbound link order, assigned by the root port
    paddr_t   addr;
    tag_t     tag;
    line_be_t byte_en;
    line_t    data;
    logic     poison;
    logic     error;    // completion with an unsuccessful status
  } pcie_tlp_t;

  // FAR ATOMIC HOME CHANNELS
  // A layout alone may build the engine with fewer trackers
`ifdef PLS_FAR_TRACKERS
  localparam int unsigned FarTrackers = `PLS_FAR_TRACKERS;
`else
  localparam int unsigned FarTrackers = 64;
`endif
  localparam int unsigned FarIdW = $clog2(FarTrackers);
  typedef logic [FarIdW-1:0] far_id_t;

  typedef struct packed {
    line_addr_t line;
    far_id_t    id;
  } far_rd_t;

  typedef struct packed {
    far_id_t id;
    line_t   data;
    logic    poison;
  } far_rdata_t;

  typedef struct packed {
    line_addr_t line;
    line_t      data;
    logic       poison;
  } far_wb_t;

  // LOCK MESSAGES
  typedef enum logic [3:0] {
    MsgLockReq  = 4'd0,
    MsgDeny     = 4'd1,
    MsgStopReq  = 4'd2,
    MsgStopAck  = 4'd3,
    MsgGrant    = 4'd4,
    MsgUnlock   = 4'd5,
    MsgFlush    = 4'd6,
    MsgFlushAck = 4'd7,
    MsgAbort    = 4'd8,
    MsgAbortAck = 4'd9,
    MsgResume   = 4'd10,
    MsgInit     = 4'd11,
    MsgInitAck  = 4'd12,
    MsgFault    = 4'd13   // relay to system master only, with more than one group
  } msg_type_e;

  typedef enum logic [1:0] {
    ClassUncached  = 2'd0,
    ClassSplitLine = 2'd1,
    ClassSplitPage = 2'd2
  } lock_class_e;
  localparam int unsigned NumLockClasses = 3;

  typedef enum logic [2:0] {
    CauseNone          = 3'd0,
    CauseStopTimeout   = 3'd1,
    CauseHoldTimeout   = 3'd2,
    CauseFlushTimeout  = 3'd3,
    CauseLinkLoss      = 3'd4,
    CausePeerRestart   = 3'd5,
    CauseLocalWatchdog = 3'd6,
    CauseAccessTimeout = 3'd7   // an MMIO access of the executor expired
  } abort_cause_e;

  typedef struct packed {
    msg_type_e    mtype;
    socket_t      src;
    epoch_t       epoch;
    requester_t   requester;
    tenant_t      tenant;
    lock_class_e  lclass;
    abort_cause_e cause;
    logic         committed;    // AbortAck: the holder's write completed
    logic         debt;         // Unlock and AbortAck: a flush is owed before Resume
    logic         stuck_valid;  // AbortAck: an agent never acknowledged
    agent_t       stuck_agent;
    timer_t       local_limit;  // StopReq: local watchdog limit, Grant: hold limit
    timer_t       link_limit;   // StopReq: the master's latched link timeout
  } lock_msg_t;

  // Fields of the two-level lock master. They ride in bits that their messages
  // leave unused, so the message width does not change: AbortAck's stuck_socket
  // and Fault's fault_socket in the socket bits of requester, Fault's lost_type
  // in the low four bits of tenant.
  // Each accessor reads only its own field of the message
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic socket_t msg_stuck_socket(lock_msg_t m);
    return m.requester[RequesterW-1-:SocketW];
  endfunction

  function automatic lock_msg_t msg_set_stuck_socket(lock_msg_t m, socket_t socket);
    lock_msg_t r = m;
    r.requester[RequesterW-1-:SocketW] = socket;
    return r;
  endfunction

  function automatic socket_t msg_fault_socket(lock_msg_t m);
    return m.requester[RequesterW-1-:SocketW];
  endfunction

  function automatic timer_t msg_hold_limit(lock_msg_t m);
    return m.local_limit;
  endfunction

  function automatic msg_type_e msg_lost_type(lock_msg_t m);
    return msg_type_e'(m.tenant[3:0]);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic lock_msg_t fault_msg(socket_t src, msg_type_e lost_type, epoch_t epoch,
                                          socket_t fault_socket);
    lock_msg_t r = '0;
    r.mtype = MsgFault;
    r.src = src;
    r.epoch = epoch;
    r.tenant[3:0] = lost_type;
    r.requester[RequesterW-1-:SocketW] = fault_socket;
    return r;
  endfunction

  // One link flit carries an optional message and the cumulative acknowledgement
  typedef struct packed {
    logic      msg_valid;
    logic      replayed;   // sent again after the link timeout
    seq_t      seq;
    lock_msg_t msg;
    logic      ack_valid;
    seq_t      ack;        // next sequence number the receiver expects
  } link_flit_t;

  // GROUPS
  // More than four sockets form two groups under a two-level lock master, and
  // a four-socket build can be strapped as two groups of two (interface
  // specification, section Eight sockets). Straps are sampled in reset.
  localparam int unsigned MaxGroups = 2;
  localparam int unsigned MaxGroupSockets = 4;
  localparam int unsigned MaxLinks = 4;  // link ports of one copy
  localparam int unsigned GroupDownDepth = 24;  // relay's queue toward one member
  localparam int unsigned SendRoomW = 3;  // free entries of a messenger send queue, 0 to 4
  localparam int unsigned CreditW = $clog2(ReplayDepth + 1);  // free credits of a link, 0 to 8
  typedef logic [MaxSockets-1:0] group_map_t;  // bit s is the group of socket s
  typedef socket_t [MaxGroups-1:0] group_masters_t;  // the group master of each group
  typedef socket_t [MaxLinks-1:0] link_peers_t;  // far socket of each link port, own if unused

  // Relay events, one-cycle pulses for the register file's counters
  typedef struct packed {
    logic stale_ack;      // a member's StopAck, FlushAck or AbortAck of another epoch dropped
    logic member_drop;    // a member's message dropped before its InitAck
    logic lockreq_drop;   // queued LockReqs dropped on the master's Init or upward link loss
    logic replay_logged;  // a member-link replay logged and not sent as Fault
    logic init_expired;   // the init wait ended before every member answered
  } group_event_t;

  // LOCAL MESSAGE PORTS
  typedef struct packed {
    socket_mask_t dst;  // one bit per destination socket, own socket included
    lock_msg_t    msg;
  } msg_tx_t;

  // Producers of lock messages inside one socket
  localparam int unsigned NumMsgProducers = 5;
  localparam int unsigned ProducerIntake = 0;  // LockReq
  localparam int unsigned ProducerArb = 1;  // Deny
  localparam int unsigned ProducerSeq = 2;  // StopReq, Grant, Flush, Abort, Resume
  localparam int unsigned ProducerLocal = 3;  // StopAck, FlushAck, AbortAck
  localparam int unsigned ProducerRmw = 4;  // Unlock

  // GRANTED LOCKED OPERATION
  typedef struct packed {
    cluster_t    cluster;
    epoch_t      epoch;
    lock_class_e lclass;
    fab_req_t    req;      // the core's locked request as accepted
  } lock_op_t;

  typedef struct packed {
    cluster_t    cluster;
    rsp_status_e status;
    operand_t    result;
  } lock_done_t;

  // Kinds of executor access, the upper bits of an access tag's slot
  typedef enum logic [1:0] {
    AccRead    = 2'd0,
    AccWrite   = 2'd1,
    AccConfirm = 2'd2,  // zero-length read behind an MMIO write
    AccPoison  = 2'd3
  } access_e;

  // SEQUENCER PHASES
  typedef enum logic [2:0] {
    PhaseIdle  = 3'd0,
    PhaseStop  = 3'd1,
    PhaseHold  = 3'd2,
    PhaseFlush = 3'd3,
    PhaseAbort = 3'd4,
    PhaseInit  = 3'd5
  } seq_phase_e;

  // TENANT POLICY
  typedef enum logic [1:0] {
    PolicyAllow = 2'd0,
    PolicyCount = 2'd1,
    PolicyTrap  = 2'd2
  } policy_e;

  typedef policy_e [NumLockClasses-1:0] tenant_policy_t;

  // ERROR LOG
  typedef struct packed {
    abort_cause_e cause;
    epoch_t       epoch;
    socket_t      socket;
    logic         agent_valid;
    agent_t       agent;
    requester_t   requester;
    paddr_t       addr;
  } err_entry_t;

  // CONFIGURATION
  typedef struct packed {
    timer_t link_timeout;
    timer_t ack_interval;
    logic [3:0] link_down_replays;
    timer_t stop_timeout;
    timer_t hold_timeout;
    timer_t flush_timeout;
    timer_t access_timeout;
    timer_t abort_ack_timeout;
    timer_t local_timeout;
    timer_t init_timeout;
    timer_t settle_time;
  } timer_cfg_t;

  localparam timer_cfg_t TimerCfgDefault = '{
      link_timeout: 20'd512,
      ack_interval: 20'd32,
      link_down_replays: 4'd8,
      stop_timeout: 20'd4096,
      hold_timeout: 20'd4096,
      flush_timeout: 20'd4096,
      access_timeout: 20'd1024,
      abort_ack_timeout: 20'd4096,
      local_timeout: 20'd32768,
      init_timeout: 20'd4096,
      settle_time: 20'd1024
  };

  // HELPERS
  function automatic requester_t requester_of(socket_t socket, cluster_t cluster);
    return {socket, cluster};
  endfunction

  function automatic node_t node_of(socket_t socket, int unsigned agent);
    node_t node;
    node.socket = socket;
    node.agent  = agent_t'(agent);
    return node;
  endfunction

  function automatic logic is_rmw_node(node_t node);
    return node.agent == agent_t'(AgentRmw);
  endfunction

endpackage
