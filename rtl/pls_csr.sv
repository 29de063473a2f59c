// APB register file with the settings, error log, interrupt and event counters.
module pls_csr
  import pls_pkg::*;
  import pls_reg_pkg::*;
  import pls_csr_map_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4, PPROT is not used
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [        31:0] pwdata,
    input  logic [         3:0] pstrb,
    output logic [        31:0] prdata,
    output logic                pready,
    output logic                pslverr,

    // SETTINGS
    output timer_cfg_t                        timers,
    output tenant_policy_t   [NumTenants-1:0] policy,
           pls_regcfg_if.csr                  regcfg,

    // EVENTS
          pls_event_if.csr                        events,
          pls_budget_if.csr                       budget,
          pls_linkstat_if.mon                     linkstat,
    input logic               [NumHomeSlices-1:0] far_rsp_taken,
    input rsp_status_e        [NumHomeSlices-1:0] far_rsp_status,

    output logic irq
);

  typedef logic [31:0] word_t;
  typedef logic [ApbAddrW-1:0] addr_t;

  // GLOBAL COUNTER INDICES
  localparam int unsigned NumAbortCauses = 5;  // CauseStopTimeout to CausePeerRestart
  localparam int unsigned NumStatuses = 7;  // RspOk to RspUnsupported
  localparam int unsigned CountAbort = 0;
  localparam int unsigned CountReplay = CountAbort + NumAbortCauses;
  localparam int unsigned CountLinkDown = CountReplay + MaxSockets;
  localparam int unsigned CountStaleIntake = CountLinkDown + MaxSockets;
  localparam int unsigned CountStaleSeq = CountStaleIntake + 1;
  localparam int unsigned CountStaleLocal = CountStaleSeq + 1;
  localparam int unsigned CountUnexpectedSeq = CountStaleLocal + 1;
  localparam int unsigned CountUnexpectedLocal = CountUnexpectedSeq + 1;
  localparam int unsigned CountStray = CountUnexpectedLocal + 1;
  localparam int unsigned CountFarSlice = CountStray + 1;
  localparam int unsigned CountFarStatus = CountFarSlice + NumHomeSlices;
  localparam int unsigned NumCounters = CountFarStatus + NumStatuses;
  localparam int unsigned CountIndexW = $clog2(NumCounters);
  localparam int unsigned AmountW = 3;  // at most 7 events of one kind per cycle

  typedef logic [CountIndexW-1:0] count_index_t;
  typedef logic [AmountW-1:0] amount_t;

  // Interrupt sources
  localparam int unsigned IrqError = IrqStatusErrorLsb;
  localparam int unsigned IrqLinkDown = IrqStatusLinkDownLsb;
  localparam int unsigned NumIrqs = 2;

  // A block of same-sized counters decodes to an index when the address falls
  // inside it.
  function automatic logic in_block(addr_t addr, addr_t base, int unsigned count);
    return addr >= base && addr < base + addr_t'(4 * count);
  endfunction

  function automatic count_index_t block_index(count_index_t first, addr_t addr, addr_t base);
    return first + count_index_t'((addr - base) >> 2);
  endfunction

  // APB PHASES
  // Every transfer takes one wait state: the first access cycle decodes and
  // acts, and the second completes with registered data.
  logic  access;
  logic  write;
  logic  done_q;
  addr_t addr;
  word_t byte_mask;

  assign access = psel && penable && !done_q;
  assign addr   = {paddr[ApbAddrW-1:2], 2'b00};

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end

  function automatic word_t merge(word_t old);
    return (old & ~byte_mask) | (pwdata & byte_mask);
  endfunction

  // STATE
  timer_cfg_t                             timers_q;
  tenant_policy_t [ NumTenants-1:0]       policy_q;
  tenant_t                                index_q;
  logic           [    NumIrqs-1:0]       irq_status_q;
  logic           [    NumIrqs-1:0]       irq_enable_q;
  logic           [    NumIrqs-1:0]       irq_pending;
  logic                                   err_valid_q;
  err_entry_t                             err_entry_q;
  logic           [  ErrCountW-1:0]       err_count_q;
  logic           [NumCounters-1:0][31:0] count_q;
  logic           [           31:0]       quiesced_hi_q;  // latched by a read of the low half

  // TENANT COUNTERS
  localparam int unsigned TallyGranted = 0;
  localparam int unsigned TallyDenied = 1;
  localparam int unsigned TallyTrapped = 2;
  localparam int unsigned TallyCounted = 3;
  localparam int unsigned NumTallies = 4;

  logic                     tally_read;
  logic    [NumTallies-1:0] tally_valid;
  tenant_t [NumTallies-1:0] tally_tenant;
  word_t   [NumTallies-1:0] tally_data;
  logic    [          63:0] quiesced_data;

  // The window's RAM copies are read in the setup phase, so their data is
  // there for the decode in the first access cycle.
  assign tally_read = psel && !penable;

  assign tally_valid[TallyGranted] = budget.grant_valid;
  assign tally_tenant[TallyGranted] = budget.grant_tenant;
  assign tally_valid[TallyDenied] = events.deny_valid;
  assign tally_tenant[TallyDenied] = events.deny_tenant;
  assign tally_valid[TallyTrapped] = events.trap_valid;
  assign tally_tenant[TallyTrapped] = events.trap_tenant;
  assign tally_valid[TallyCounted] = events.count_valid;
  assign tally_tenant[TallyCounted] = events.count_tenant;

  for (genvar k = 0; k < NumTallies; k++) begin : g_tally
    pls_csr_tally #(
        .WIDTH   (32),
        .AMOUNT_W(1)
    ) u_tally (
        .clk         (clk),
        .rst_n       (rst_n),
        .event_valid (tally_valid[k]),
        .event_tenant(tally_tenant[k]),
        .event_amount(1'b1),
        .read_en     (tally_read),
        .read_tenant (index_q),
        .read_data   (tally_data[k])
    );
  end

  pls_csr_tally #(
      .WIDTH   (64),
      .AMOUNT_W(QuiesceCountW)
  ) u_quiesced (
      .clk         (clk),
      .rst_n       (rst_n),
      .event_valid (budget.tenure_valid),
      .event_tenant(budget.tenure_tenant),
      .event_amount(budget.tenure_cycles),
      .read_en     (tally_read),
      .read_tenant (index_q),
      .read_data   (quiesced_data)
  );

  // REGULATOR WINDOW
  word_t lock_rate_word;
  word_t lock_depth_word;
  word_t quiesce_rate_word;
  word_t quiesce_depth_word;
  word_t mode_word;

  always_comb begin
    lock_rate_word = word_t'(regcfg.view_cfg[BucketLock].rate);
    lock_depth_word = word_t'(regcfg.view_cfg[BucketLock].depth);
    quiesce_rate_word = word_t'(regcfg.view_cfg[BucketQuiesce].rate);
    quiesce_depth_word = word_t'(regcfg.view_cfg[BucketQuiesce].depth);
    mode_word = '0;
    mode_word[BucketModeLockLsb+:BucketModeLockW] = regcfg.view_cfg[BucketLock].mode;
    mode_word[BucketModeQuiesceLsb+:BucketModeQuiesceW] = regcfg.view_cfg[BucketQuiesce].mode;
  end

  assign regcfg.view_tenant = index_q;

  // DECODE
  logic          mapped;
  logic          read_only;
  word_t         read_value;
  logic          counter_hit;
  count_index_t  counter_index;
  logic          window_write;
  bucket_field_e window_field;
  word_t         window_old;
  logic          policy_hit;
  tenant_t       policy_tenant;
  word_t         policy_word;

  assign policy_tenant = tenant_t'((addr - PolicyOffset) >> 2);
  assign policy_hit = in_block(addr, PolicyOffset, PolicyEntries);

  always_comb begin
    policy_word = '0;
    policy_word[PolicyUncachedLsb+:PolicyUncachedW] = policy_q[policy_tenant][ClassUncached];
    policy_word[PolicySplitLineLsb+:PolicySplitLineW] = policy_q[policy_tenant][ClassSplitLine];
    policy_word[PolicySplitPageLsb+:PolicySplitPageW] = policy_q[policy_tenant][ClassSplitPage];
  end

  always_comb begin
    counter_hit   = 1'b1;
    counter_index = '0;
    if (in_block(addr, AbortStopTimeoutOffset, NumAbortCauses)) begin
      counter_index = block_index(count_index_t'(CountAbort), addr, AbortStopTimeoutOffset);
    end else if (in_block(addr, ReplayCountOffset, ReplayCountEntries)) begin
      counter_index = block_index(count_index_t'(CountReplay), addr, ReplayCountOffset);
    end else if (in_block(addr, LinkDownCountOffset, LinkDownCountEntries)) begin
      counter_index = block_index(count_index_t'(CountLinkDown), addr, LinkDownCountOffset);
    end else if (addr == StaleIntakeOffset) begin
      counter_index = count_index_t'(CountStaleIntake);
    end else if (addr == StaleSeqOffset) begin
      counter_index = count_index_t'(CountStaleSeq);
    end else if (addr == StaleLocalOffset) begin
      counter_index = count_index_t'(CountStaleLocal);
    end else if (addr == UnexpectedSeqOffset) begin
      counter_index = count_index_t'(CountUnexpectedSeq);
    end else if (addr == UnexpectedLocalOffset) begin
      counter_index = count_index_t'(CountUnexpectedLocal);
    end else if (addr == StrayCompletionsOffset) begin
      counter_index = count_index_t'(CountStray);
    end else if (in_block(addr, FarSliceCountOffset, FarSliceCountEntries)) begin
      counter_index = block_index(count_index_t'(CountFarSlice), addr, FarSliceCountOffset);
    end else if (in_block(addr, FarStatusCountOffset, FarStatusCountEntries)) begin
      counter_index = block_index(count_index_t'(CountFarStatus), addr, FarStatusCountOffset);
    end else begin
      counter_hit = 1'b0;
    end
  end

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    read_value = '0;
    window_write = 1'b0;
    window_field = FieldLockRate;
    window_old = '0;

    if (counter_hit) begin
      read_only  = 1'b1;
      read_value = count_q[counter_index];
    end else if (policy_hit) begin
      read_value = policy_word;
    end else begin
      unique case (addr)
        // TIMERS
        TimerLinkOffset: read_value = word_t'(timers_q.link_timeout);
        TimerAckIntervalOffset: read_value = word_t'(timers_q.ack_interval);
        LinkDownReplaysOffset: read_value = word_t'(timers_q.link_down_replays);
        TimerStopOffset: read_value = word_t'(timers_q.stop_timeout);
        TimerHoldOffset: read_value = word_t'(timers_q.hold_timeout);
        TimerFlushOffset: read_value = word_t'(timers_q.flush_timeout);
        TimerAccessOffset: read_value = word_t'(timers_q.access_timeout);
        TimerAbortAckOffset: read_value = word_t'(timers_q.abort_ack_timeout);
        TimerLocalOffset: read_value = word_t'(timers_q.local_timeout);
        TimerInitOffset: read_value = word_t'(timers_q.init_timeout);
        TimerSettleOffset: read_value = word_t'(timers_q.settle_time);

        // INTERRUPT
        IrqStatusOffset: read_value = word_t'(irq_status_q);
        IrqEnableOffset: read_value = word_t'(irq_enable_q);
        IrqPendingOffset: begin
          read_only  = 1'b1;
          read_value = word_t'(irq_pending);
        end

        // ERROR LOG
        ErrStatusOffset: read_value = word_t'(err_valid_q);
        ErrInfoOffset: begin
          read_only = 1'b1;
          read_value[ErrInfoCauseLsb+:ErrInfoCauseW] = err_entry_q.cause;
          // The fields are sized for eight sockets
          read_value[ErrInfoSocketLsb+:ErrInfoSocketW] = ErrInfoSocketW'(err_entry_q.socket);
          read_value[ErrInfoRequesterLsb+:ErrInfoRequesterW] =
              ErrInfoRequesterW'(err_entry_q.requester);
          read_value[ErrInfoEpochLsb+:ErrInfoEpochW] = err_entry_q.epoch;
          read_value[ErrInfoAgentLsb+:ErrInfoAgentW] = err_entry_q.agent;
          read_value[ErrInfoAgentValidLsb+:ErrInfoAgentValidW] = err_entry_q.agent_valid;
        end
        ErrAddrLoOffset: begin
          read_only  = 1'b1;
          read_value = err_entry_q.addr[31:0];
        end
        ErrAddrHiOffset: begin
          read_only  = 1'b1;
          read_value = word_t'(err_entry_q.addr[PaW-1:32]);
        end
        ErrCountOffset: begin
          read_only  = 1'b1;
          read_value = word_t'(err_count_q);
        end

        // TENANT WINDOW
        TenantIndexOffset: read_value = word_t'(index_q);
        LockRateOffset: begin
          read_value   = lock_rate_word;
          window_write = 1'b1;
          window_field = FieldLockRate;
          window_old   = lock_rate_word;
        end
        LockDepthOffset: begin
          read_value   = lock_depth_word;
          window_write = 1'b1;
          window_field = FieldLockDepth;
          window_old   = lock_depth_word;
        end
        QuiesceRateOffset: begin
          read_value   = quiesce_rate_word;
          window_write = 1'b1;
          window_field = FieldQuiesceRate;
          window_old   = quiesce_rate_word;
        end
        QuiesceDepthOffset: begin
          read_value   = quiesce_depth_word;
          window_write = 1'b1;
          window_field = FieldQuiesceDepth;
          window_old   = quiesce_depth_word;
        end
        BucketModeOffset: begin
          read_value   = mode_word;
          window_write = 1'b1;
          window_field = FieldMode;
          window_old   = mode_word;
        end
        LockLevelOffset: begin
          read_only  = 1'b1;
          read_value = word_t'(regcfg.view_level[BucketLock]);
        end
        QuiesceLevelOffset: begin
          read_only  = 1'b1;
          read_value = word_t'(regcfg.view_level[BucketQuiesce]);
        end
        TenantGrantedOffset: begin
          read_only  = 1'b1;
          read_value = tally_data[TallyGranted];
        end
        TenantDeniedOffset: begin
          read_only  = 1'b1;
          read_value = tally_data[TallyDenied];
        end
        TenantTrappedOffset: begin
          read_only  = 1'b1;
          read_value = tally_data[TallyTrapped];
        end
        TenantCountedOffset: begin
          read_only  = 1'b1;
          read_value = tally_data[TallyCounted];
        end
        TenantQuiescedLoOffset: begin
          read_only  = 1'b1;
          read_value = quiesced_data[31:0];
        end
        TenantQuiescedHiOffset: begin
          read_only  = 1'b1;
          read_value = quiesced_hi_q;
        end
        default: mapped = 1'b0;
      endcase
    end

    if (paddr[1:0] != 2'b00) begin
      mapped = 1'b0;
    end
  end

  // A transfer acts only if it completes without an error
  logic failed;

  assign failed = !mapped || (pwrite && read_only);
  assign write  = access && pwrite && !failed;

  // REGULATOR WRITES
  // Registered once, so that no path runs from the APB inputs into the
  // regulator's tables. The setting changes in the cycle after pready, in
  // time for the view that the next transfer reads.
  logic          regcfg_valid_q;
  tenant_t       regcfg_tenant_q;
  bucket_field_e regcfg_field_q;
  depth_t        regcfg_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regcfg_valid_q  <= 1'b0;
      regcfg_tenant_q <= '0;
      regcfg_field_q  <= FieldLockRate;
      regcfg_data_q   <= '0;
    end else begin
      regcfg_valid_q <= write && window_write;
      if (write && window_write) begin
        regcfg_tenant_q <= index_q;
        regcfg_field_q  <= window_field;
        regcfg_data_q   <= depth_t'(merge(window_old));
      end
    end
  end

  assign regcfg.write_valid  = regcfg_valid_q;
  assign regcfg.write_tenant = regcfg_tenant_q;
  assign regcfg.write_field  = regcfg_field_q;
  assign regcfg.write_data   = regcfg_data_q;

  // APB RESPONSE
  word_t rdata_q;
  logic  error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      done_q  <= access;
      error_q <= access && failed;
      if (access && !pwrite) begin
        rdata_q <= failed ? '0 : read_value;
      end
    end
  end

  // Gated so that no transfer completes in the first cycle of a reset
  assign pready  = done_q && rst_n;
  assign pslverr = error_q && rst_n;
  assign prdata  = rdata_q;

  // SETTINGS
  // Every register written here is at most a timer wide
  timer_t written;

  assign written = timer_t'(merge(read_value));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timers_q <= TimerCfgDefault;
      policy_q <= '{default: '{default: PolicyAllow}};
      index_q <= '0;
      irq_enable_q <= '0;
    end else if (write) begin
      unique case (addr)
        TimerLinkOffset: timers_q.link_timeout <= timer_t'(written);
        TimerAckIntervalOffset: timers_q.ack_interval <= timer_t'(written);
        LinkDownReplaysOffset: timers_q.link_down_replays <= written[LinkDownReplaysW-1:0];
        TimerStopOffset: timers_q.stop_timeout <= timer_t'(written);
        TimerHoldOffset: timers_q.hold_timeout <= timer_t'(written);
        TimerFlushOffset: timers_q.flush_timeout <= timer_t'(written);
        TimerAccessOffset: timers_q.access_timeout <= timer_t'(written);
        TimerAbortAckOffset: timers_q.abort_ack_timeout <= timer_t'(written);
        TimerLocalOffset: timers_q.local_timeout <= timer_t'(written);
        TimerInitOffset: timers_q.init_timeout <= timer_t'(written);
        TimerSettleOffset: timers_q.settle_time <= timer_t'(written);
        IrqEnableOffset: irq_enable_q <= written[NumIrqs-1:0];
        TenantIndexOffset: index_q <= tenant_t'(written);
        default: ;
      endcase
      if (policy_hit) begin
        policy_q[policy_tenant][ClassUncached] <=
            policy_e'(written[PolicyUncachedLsb+:PolicyUncachedW]);
        policy_q[policy_tenant][ClassSplitLine] <=
            policy_e'(written[PolicySplitLineLsb+:PolicySplitLineW]);
        policy_q[policy_tenant][ClassSplitPage] <=
            policy_e'(written[PolicySplitPageLsb+:PolicySplitPageW]);
      end
    end
  end

  assign timers = timers_q;
  assign policy = policy_q;

  // Reading the low half of the 64-bit counter latches its high half
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiesced_hi_q <= '0;
    end else if (access && !pwrite && !failed && addr == TenantQuiescedLoOffset) begin
      quiesced_hi_q <= quiesced_data[63:32];
    end
  end

  // WRITE-ONE-TO-CLEAR
  // Set wins over a clear in the same cycle, so no event is lost.
  logic [NumIrqs-1:0] irq_clear;
  logic               err_clear;

  assign irq_clear = (write && addr == IrqStatusOffset) ? pwdata[NumIrqs-1:0] & {NumIrqs{pstrb[0]}} : '0;
  assign err_clear = write && addr == ErrStatusOffset && pstrb[0] && pwdata[0];

  // LINK STATE
  // Only a link that the messenger declared down counts. A relay starting its
  // member links over also drops link_up.
  socket_mask_t link_down_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_down_q <= '0;
    end else begin
      link_down_q <= linkstat.link_down;
    end
  end

  // INTERRUPT
  logic [NumIrqs-1:0] irq_set;

  assign irq_set[IrqError] = events.error_valid;
  assign irq_set[IrqLinkDown] = link_down_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_pending = irq_status_q & irq_enable_q;
  assign irq = irq_pending != '0;

  // ERROR LOG
  // The first error is kept in full, and a later one that names the stuck
  // agent of the logged abort fills in its agent instead of counting. Other
  // entries of the same epoch can lack an agent too, and an abort can carry
  // CauseLinkLoss like a replay, so only an entry marked as an Abort received
  // is filled.
  logic                 err_abort_q;  // the logged entry is an Abort received
  logic                 log_empty;
  logic                 fill;
  logic [  ErrCountW:0] err_added;
  logic [ErrCountW+1:0] err_sum;

  assign log_empty = !err_valid_q || err_clear;
  assign fill = events.error_fill && err_abort_q && !err_entry_q.agent_valid &&
      err_entry_q.epoch == events.error_entry.epoch;

  always_comb begin
    err_added = (ErrCountW + 1)'(events.error_more);
    if (events.error_valid && !log_empty && !fill) begin
      err_added += 1'b1;
    end
    err_sum = (log_empty ? '0 : {2'b00, err_count_q}) + {1'b0, err_added};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_abort_q <= 1'b0;
      err_entry_q <= '0;
      err_count_q <= '0;
    end else if (events.error_valid) begin
      if (log_empty) begin
        err_valid_q <= 1'b1;
        err_abort_q <= events.error_abort;
        err_entry_q <= events.error_entry;
      end else if (fill) begin
        err_entry_q.socket      <= events.error_entry.socket;
        err_entry_q.agent_valid <= 1'b1;
        err_entry_q.agent       <= events.error_entry.agent;
      end
      err_count_q <= (err_sum > (ErrCountW + 2)'({ErrCountW{1'b1}})) ? '1 : err_sum[ErrCountW-1:0];
    end else if (err_clear) begin
      err_valid_q <= 1'b0;
      err_abort_q <= 1'b0;
      err_entry_q <= '0;
      err_count_q <= '0;
    end
  end

  // EVENT COUNTERS
  amount_t [NumCounters-1:0] count_add;

  always_comb begin
    count_add = '0;

    if (events.abort_valid && events.abort_cause >= CauseStopTimeout &&
        events.abort_cause <= CausePeerRestart) begin
      count_add[CountAbort+int'(events.abort_cause)-1] = 1;
    end

    for (int unsigned s = 0; s < MaxSockets; s++) begin
      if (linkstat.replay_valid && linkstat.replay_socket == socket_t'(s)) begin
        count_add[CountReplay+s] = 1;
      end
      count_add[CountLinkDown+s] = amount_t'(link_down_q[s]);
    end

    count_add[CountStaleIntake] = amount_t'(events.intake_stale);
    count_add[CountStaleSeq] = amount_t'(events.seq_stale);
    count_add[CountStaleLocal] = amount_t'(events.local_stale);
    count_add[CountUnexpectedSeq] = amount_t'(events.seq_unexpected);
    count_add[CountUnexpectedLocal] = amount_t'(events.local_unexpected);
    count_add[CountStray] = amount_t'(events.rmw_stray[0]) + amount_t'(events.rmw_stray[1]);

    for (int unsigned h = 0; h < NumHomeSlices; h++) begin
      count_add[CountFarSlice+h] = amount_t'(far_rsp_taken[h]);
      if (far_rsp_taken[h] && int'(far_rsp_status[h]) < NumStatuses) begin
        count_add[CountFarStatus+int'(far_rsp_status[h])] += 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumCounters; i++) begin
        count_q[i] <= count_q[i] + 32'(count_add[i]);
      end
    end
  end

endmodule
