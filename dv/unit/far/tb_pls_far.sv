`timescale 1ns / 1ps

module tb_pls_far;
  import pls_pkg::*;

  `include "tb_far_ref.svh"

  // LIMITS
  localparam int unsigned WantedBound = 16;  // write-back after line_wanted
  localparam int unsigned StarveLimit = 2000;
  localparam int unsigned DrainLimit = 40000;
  localparam longint WatchdogCycles = 400000;
  localparam int unsigned NumKeys = 4096;  // 64 requesters, 64 tags each

  typedef struct {
    fab_req_t req;
    longint   not_before;
  } send_t;

  typedef struct {
    bit      engine;  // the engine's own read, otherwise another access
    far_id_t id;
    longint  since;
  } waiter_t;

  typedef struct {
    far_rdata_t rdata;
    line_addr_t line;
    longint     due;
  } return_t;

  // CLOCK, RESET AND THE ENGINE
  logic clk = 1'b0;
  always #1.5 clk = ~clk;
  logic rst_n = 1'b0;
  node_t engine_node;
  logic line_wanted_valid = 1'b0;
  line_addr_t line_wanted = '0;

  pls_chan_if #(.T(fab_req_t)) far_req ();
  pls_chan_if #(.T(fab_rsp_t)) far_rsp ();
  pls_chan_if #(.T(far_rd_t)) far_rd ();
  pls_chan_if #(.T(far_rdata_t)) far_rdata ();
  pls_chan_if #(.T(far_wb_t)) far_wb ();

  assign engine_node = node_of(socket_t'(1), AgentFarBase + 2);

  pls_far dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .node             (engine_node),
      .far_req          (far_req),
      .far_rsp          (far_rsp),
      .far_rd           (far_rd),
      .far_rdata        (far_rdata),
      .far_wb           (far_wb),
      .line_wanted_valid(line_wanted_valid),
      .line_wanted      (line_wanted)
  );

  // TRANSFERS AT EACH EDGE
  logic rst_q = 1'b0;
  logic req_fire_q = 1'b0;
  logic rsp_fire_q = 1'b0;
  logic rd_fire_q = 1'b0;
  logic rdata_fire_q = 1'b0;
  logic wb_fire_q = 1'b0;
  fab_rsp_t rsp_flit_q;
  far_rd_t rd_flit_q;
  far_wb_t wb_flit_q;

  always @(posedge clk) begin
    rst_q <= rst_n;
    req_fire_q <= far_req.valid && far_req.ready;
    rsp_fire_q <= far_rsp.valid && far_rsp.ready;
    rd_fire_q <= far_rd.valid && far_rd.ready;
    rdata_fire_q <= far_rdata.valid && far_rdata.ready;
    wb_fire_q <= far_wb.valid && far_wb.ready;
    rsp_flit_q <= far_rsp.flit;
    rd_flit_q <= far_rd.flit;
    wb_flit_q <= far_wb.flit;
  end

  // HANDSHAKE RULES OF THE ENGINE'S OUTPUTS
  assert property (@(posedge clk) disable iff (!rst_n)
      far_rsp.valid && !far_rsp.ready |=> far_rsp.valid && $stable(
      far_rsp.flit
  ))
  else fail("far_rsp dropped or changed before the transfer");
  assert property (@(posedge clk) disable iff (!rst_n)
      far_rd.valid && !far_rd.ready |=> far_rd.valid && $stable(
      far_rd.flit
  ))
  else fail("far_rd dropped or changed before the transfer");
  assert property (@(posedge clk) disable iff (!rst_n)
      far_wb.valid && !far_wb.ready |=> far_wb.valid && $stable(
      far_wb.flit
  ))
  else fail("far_wb dropped or changed before the transfer");
  assert property (@(posedge clk) !rst_n |-> !(far_req.valid && far_req.ready))
  else fail("far_req accepted an atomic in reset");
  assert property (@(posedge clk) !rst_n |-> !(far_rdata.valid && far_rdata.ready))
  else fail("far_rdata accepted read data in reset");

  // RUN STATE
  string test_name = "random";
  int unsigned seed = 1;
  longint cycle = 0;
  bit started = 1'b0;
  tb_far_ref model;
  int unsigned tb_errors = 0;
  string tb_first_error = "";

  // Knobs
  int unsigned latency_min = 4;
  int unsigned latency_max = 24;
  int unsigned rsp_ready_pct = 100;
  int unsigned rd_ready_pct = 100;
  int unsigned wb_ready_pct = 100;
  int unsigned rdata_gap_pct = 0;
  int unsigned req_gap_pct = 0;
  int unsigned wanted_pct = 0;  // another access to a held line, per cycle
  int unsigned poison_permille = 0;  // a line goes bad between chains
  int unsigned scrub_permille = 0;  // the home rewrites a line between chains
  line_addr_t event_pool[$];  // lines that random home events may pick

  // RESET
  int unsigned reset_request = 0;
  int unsigned reset_left = 6;  // cycles still in reset, the first reset included
  bit reset_access = 1'b0;
  bit reset_victim_valid = 1'b0;
  line_addr_t reset_victim;
  int unsigned resets = 0;

  // REQUESTS
  send_t send_q[$];
  fab_req_t req_driven;
  bit key_busy[int];
  int unsigned next_key = 0;
  int last_key[line_addr_t];  // last ordered atomic accepted to a line
  int unsigned open_on_line[line_addr_t];
  longint rsp_first[int];  // first cycle a response was presented, by key
  bit rsp_pending = 1'b0;

  // HOME SLICE
  line_t mem[line_addr_t];
  bit mem_poison[line_addr_t];
  bit held[line_addr_t];
  bit data_sent[line_addr_t];
  int unsigned reads_open[line_addr_t];
  waiter_t waiters[line_addr_t][$];
  return_t returns[$];
  bit id_busy[int];
  bit rdata_presented = 1'b0;
  return_t rdata_current;
  line_addr_t wanted_q[$];
  longint wanted_at[line_addr_t];
  int wanted_key[line_addr_t];  // last atomic accepted before line_wanted
  int wanted_same[line_addr_t];  // one accepted in the cycle of line_wanted, which may join
  bit wb_pending = 1'b0;
  bit starved_reported[line_addr_t];

  // MEASUREMENTS
  longint accept_cycles[$];
  longint response_cycles[$];
  int unsigned reads = 0;
  int unsigned write_backs = 0;
  int unsigned both_same_cycle = 0;
  int unsigned same_line_same_cycle = 0;
  int unsigned read_of_held = 0;
  int unsigned reads_open_max = 0;
  int unsigned wanted_pulses = 0;
  int unsigned wanted_checked = 0;
  int unsigned wanted_max = 0;
  int unsigned plain_served = 0;
  longint plain_wait_max = 0;
  longint rdata_cycle[line_addr_t];  // last read data transfer per line
  bit measure = 1'b0;

  function automatic void fail(string message);
    tb_errors++;
    if (tb_first_error == "") tb_first_error = message;
    if (tb_errors <= 20) $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  function automatic int unsigned errors();
    return tb_errors + model.errors;
  endfunction

  // HOME MEMORY
  function automatic line_t mem_value(line_addr_t line);
    if (!mem.exists(line)) begin
      mem[line] = model.initial_line(line);
      mem_poison[line] = 1'b0;
    end
    return mem[line];
  endfunction

  function automatic void home_write(line_addr_t line, line_t data, bit poison);
    void'(mem_value(line));
    mem[line] = data;
    mem_poison[line] = poison;
    model.home_write(line, data, poison);
  endfunction

  function automatic bit between_chains(line_addr_t line);
    return !(held.exists(line) && held[line]) && waiters[line].size() == 0 &&
        !(open_on_line.exists(line) && open_on_line[line] != 0) &&
        !(reads_open.exists(line) && reads_open[line] != 0);
  endfunction

  function automatic bit is_held(line_addr_t line);
    return held.exists(line) && held[line];
  endfunction

  // READS AND WRITE-BACKS
  function automatic void grant(line_addr_t line, far_id_t id);
    return_t item;
    held[line] = 1'b1;
    data_sent[line] = 1'b0;
    item.line = line;
    item.rdata.id = id;
    item.rdata.data = mem_value(line);
    item.rdata.poison = mem_poison[line];
    item.due = cycle + $urandom_range(latency_max, latency_min);
    returns.push_back(item);
  endfunction

  function automatic void ask_wanted(line_addr_t line);
    wanted_q.push_back(line);
  endfunction

  function automatic void on_read(far_rd_t rd);
    reads++;
    if (id_busy.exists(int'(rd.id)))
      fail($sformatf("read id %0d reused while its read is open", rd.id));
    id_busy[int'(rd.id)] = 1'b1;
    if (!model.ordered_count.exists(rd.line) || model.ordered_count[rd.line] == 0)
      fail($sformatf("read of line %h, which no accepted atomic names", rd.line));
    if (!reads_open.exists(rd.line)) reads_open[rd.line] = 0;
    reads_open[rd.line]++;
    if (reads_open[rd.line] > reads_open_max) reads_open_max = reads_open[rd.line];
    if (is_held(rd.line)) begin
      waiter_t waiter;
      read_of_held++;
      waiter.engine = 1'b1;
      waiter.id = rd.id;
      waiter.since = cycle;
      waiters[rd.line].push_back(waiter);
    end else begin
      grant(rd.line, rd.id);
    end
  endfunction

  function automatic void on_write_back(far_wb_t wb);
    write_backs++;
    if (!is_held(wb.line)) begin
      fail($sformatf("write-back of line %h, which the engine does not hold", wb.line));
      return;
    end
    if (!data_sent[wb.line]) fail($sformatf("write-back of line %h before its read data", wb.line));
    model.write_back(wb);
    mem[wb.line] = wb.data;
    mem_poison[wb.line] = wb.poison;
    held[wb.line] = 1'b0;
    reads_open[wb.line]--;
    wanted_at.delete(wb.line);
    wanted_key.delete(wb.line);
    wanted_same.delete(wb.line);
    starved_reported.delete(wb.line);

    // waiting accesses in arrival order, up to the next engine read
    while (waiters[wb.line].size() != 0) begin
      waiter_t waiter;
      waiter = waiters[wb.line].pop_front();
      if (waiter.engine) begin
        grant(wb.line, waiter.id);
        if (waiters[wb.line].size() != 0) ask_wanted(wb.line);
        break;
      end
      plain_served++;
      if (cycle - waiter.since > plain_wait_max) plain_wait_max = cycle - waiter.since;
    end
  endfunction

  // Another access arrives for a line that a chain holds
  function automatic void plain_access(line_addr_t line);
    waiter_t waiter;
    if (!is_held(line)) return;
    waiter.engine = 1'b0;
    waiter.id = '0;
    waiter.since = cycle;
    waiters[line].push_back(waiter);
    ask_wanted(line);
  endfunction

  // The write-back must follow line_wanted within the bound, counted from the
  // later of the pulse and the first response of the last atomic that had joined.
  // A response comes after its atomic executes, so the check is never stricter
  // than the bound.
  function automatic void check_wanted_bound(line_addr_t line);
    longint base;
    int key;
    if (!wanted_at.exists(line)) return;
    base = wanted_at[line];
    key  = wanted_key[line];
    if (wanted_same.exists(line) && rsp_first.exists(wanted_same[line])) key = wanted_same[line];
    if (key >= 0) begin
      if (!rsp_first.exists(key)) return;
      if (rsp_first[key] > base) base = rsp_first[key];
    end
    wanted_checked++;
    if (cycle - base > wanted_max) wanted_max = int'(cycle - base);
    if (cycle - base > WantedBound)
      fail($sformatf(
           "write-back of line %h came %0d cycles after line_wanted and its last atomic",
           line,
           cycle - base
           ));
  endfunction

  // RESET OF THE COPY
  // The home answers the open atomics, poisons the lines it holds and releases them.
  function automatic void home_reset();
    foreach (model.open[key]) key_busy.delete(key);
    reset_victim_valid = 1'b0;
    foreach (held[line])
    if (held[line] && !reset_victim_valid) begin
      reset_victim_valid = 1'b1;
      reset_victim = line;
    end
    model.reset_answer();
    open_on_line.delete();
    foreach (held[line]) if (held[line]) mem_poison[line] = 1'b1;
    held.delete();
    data_sent.delete();
    reads_open.delete();
    waiters.delete();
    returns.delete();
    id_busy.delete();
    rdata_presented = 1'b0;
    far_rdata.valid = 1'b0;
    wanted_q.delete();
    wanted_at.delete();
    wanted_key.delete();
    wanted_same.delete();
    rsp_pending = 1'b0;
    wb_pending  = 1'b0;
    foreach (model.image[line]) model.home_write(line, mem_value(line), mem_poison[line]);
  endfunction

  // REQUEST HELPERS
  function automatic paddr_t addr_of(line_addr_t line, int unsigned offset);
    return {line, 6'(offset)};
  endfunction

  function automatic line_addr_t line_at(int unsigned index);
    return line_addr_t'(46'h0_0321_0000_0000) + line_addr_t'(index);
  endfunction

  function automatic fab_req_t atomic(paddr_t addr, amo_op_e amo, amo_size_e size,
                                      operand_t operand, operand_t compare);
    fab_req_t req;
    int key;
    req = '0;
    key = -1;
    for (int i = 0; i < NumKeys; i++) begin
      int candidate;
      candidate = int'((next_key + i) % NumKeys);
      if (!key_busy.exists(candidate)) begin
        key = candidate;
        break;
      end
    end
    if (key < 0) begin
      fail("out of requester tags");
      key = 0;
    end
    next_key = (key + 1) % NumKeys;
    req.op = OpAtomic;
    req.attr = AttrWriteBack;
    req.addr = addr;
    req.src = node_of(socket_t'((key % 64) / 16), (key % 64) % 16);
    req.tag = tag_t'(key / 64);
    req.amo = amo;
    req.size = size;
    req.operand = operand;
    req.compare = compare;
    req.tenant = tenant_t'($urandom);
    req.data = {16{$urandom}};
    req.byte_en = {$urandom, $urandom};
    key_busy[tb_far_ref::key_of(req.src, req.tag)] = 1'b1;
    return req;
  endfunction

  function automatic void send(fab_req_t req, longint not_before = 0);
    send_t item;
    item.req = req;
    item.not_before = not_before;
    send_q.push_back(item);
  endfunction

  function automatic operand_t random_operand();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic fab_req_t random_atomic(line_addr_t line);
    int unsigned size_log;
    amo_op_e amo;
    operand_t operand;
    operand_t compare;
    int unsigned bytes;
    size_log = $urandom_range(4);
    bytes = 1 << size_log;
    amo = amo_op_e'($urandom_range(9));
    if (size_log == 4) amo = AmoCas;
    operand = random_operand();
    compare = random_operand();
    if ($urandom_range(1) == 0) operand = operand & 128'hff;
    return atomic(
        addr_of(
            line, ($urandom_range(63) / bytes) * bytes
        ),
        amo,
        amo_size_e'(size_log),
        operand,
        compare
    );
  endfunction

  // CYCLE
  function automatic bit draw(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void take_transfers();
    if (req_fire_q) begin
      tb_far_expect_t item;
      int key;
      if (!rst_q) fail("atomic accepted in reset");
      item = model.accept(req_driven, cycle - 1);
      key  = tb_far_ref::key_of(req_driven.src, req_driven.tag);
      if (item.ordered) begin
        if (!open_on_line.exists(item.line)) open_on_line[item.line] = 0;
        open_on_line[item.line]++;
        last_key[item.line] = key;
        if (wanted_at.exists(item.line) && wanted_at[item.line] == cycle - 1)
          wanted_same[item.line] = key;
      end
      rsp_first.delete(key);
      if (measure) accept_cycles.push_back(cycle - 1);
      void'(send_q.pop_front());
      far_req.valid = 1'b0;
    end
    if (rsp_fire_q) begin
      int key;
      key = tb_far_ref::key_of(rsp_flit_q.dst, rsp_flit_q.tag);
      if (model.open.exists(key) && model.open[key].ordered) open_on_line[model.open[key].line]--;
      model.response(rsp_flit_q);
      key_busy.delete(key);
      rsp_pending = 1'b0;
      if (measure) response_cycles.push_back(cycle - 1);
    end
    if (wb_fire_q && rd_fire_q) begin
      both_same_cycle++;
      if (wb_flit_q.line == rd_flit_q.line) same_line_same_cycle++;
    end
    if (wb_fire_q) begin
      on_write_back(wb_flit_q);
      wb_pending = 1'b0;
    end
    if (rd_fire_q) on_read(rd_flit_q);
    if (rdata_fire_q) begin
      rdata_presented = 1'b0;
      far_rdata.valid = 1'b0;
      id_busy.delete(int'(rdata_current.rdata.id));
      data_sent[rdata_current.line]   = 1'b1;
      rdata_cycle[rdata_current.line] = cycle - 1;
    end
  endfunction

  function automatic void watch_outputs();
    if (far_rsp.valid && !rsp_pending) begin
      rsp_pending = 1'b1;
      rsp_first[tb_far_ref::key_of(far_rsp.flit.dst, far_rsp.flit.tag)] = cycle;
    end
    if (far_wb.valid && !wb_pending) begin
      wb_pending = 1'b1;
      check_wanted_bound(far_wb.flit.line);
    end
  endfunction

  function automatic void home_events();
    foreach (waiters[line])
    if (waiters[line].size() != 0 && cycle - waiters[line][0].since > StarveLimit &&
        !starved_reported.exists(
            line
        )) begin
      starved_reported[line] = 1'b1;
      fail($sformatf(
           "an access to line %h waited %0d cycles for the engine's write-back", line, StarveLimit
           ));
    end
    if (wanted_pct != 0 && draw(wanted_pct)) begin
      line_addr_t candidates[$];
      foreach (held[line]) if (held[line]) candidates.push_back(line);
      if (candidates.size() != 0) plain_access(candidates[$urandom_range(candidates.size()-1)]);
    end
    if (event_pool.size() != 0 && $urandom_range(999) < poison_permille + scrub_permille) begin
      line_addr_t line;
      line = event_pool[$urandom_range(event_pool.size()-1)];
      if (between_chains(line)) begin
        if ($urandom_range(poison_permille + scrub_permille - 1) < poison_permille)
          home_write(line, mem_value(line), 1'b1);
        else home_write(line, {16{$urandom}}, 1'b0);
      end
    end
  endfunction

  function automatic void drive();
    bit open;
    open = rst_n;

    // line_wanted for one held line per cycle
    line_wanted_valid = 1'b0;
    while (wanted_q.size() != 0) begin
      line_addr_t line;
      line = wanted_q.pop_front();
      if (!is_held(line)) continue;
      line_wanted_valid = 1'b1;
      line_wanted = line;
      wanted_pulses++;
      if (!wanted_at.exists(line)) begin
        wanted_at[line]  = cycle;
        wanted_key[line] = last_key.exists(line) ? last_key[line] : -1;
      end
      break;
    end

    // read data, earliest due first
    if (open && !rdata_presented && !draw(rdata_gap_pct)) begin
      int pick;
      pick = -1;
      foreach (returns[i])
      if (returns[i].due <= cycle && (pick < 0 || returns[i].due < returns[pick].due)) pick = i;
      if (pick >= 0) begin
        rdata_current = returns[pick];
        returns.delete(pick);
        rdata_presented = 1'b1;
        far_rdata.valid = 1'b1;
        far_rdata.flit  = rdata_current.rdata;
      end
    end

    // next atomic, also while in reset
    if (!far_req.valid && send_q.size() != 0 && send_q[0].not_before <= cycle && !draw(
            req_gap_pct
        )) begin
      req_driven = send_q[0].req;
      far_req.valid = 1'b1;
      far_req.flit = req_driven;
    end

    far_rsp.ready = open && draw(rsp_ready_pct);
    far_rd.ready  = open && draw(rd_ready_pct);
    far_wb.ready  = open && draw(wb_ready_pct);
  endfunction

  always @(negedge clk)
    if (started) begin
      cycle++;
      if (cycle > WatchdogCycles) begin
        fail($sformatf("watchdog: test ran past %0d cycles", WatchdogCycles));
        finish_test();
      end
      take_transfers();
      if (reset_request != 0) begin
        rst_n = 1'b0;
        home_reset();
        reset_left = reset_request;
        reset_request = 0;
        // Atomics not yet delivered stay at the home. The one presented waits
        // through the reset, and the held line and a fresh one follow it.
        if (reset_access) begin
          send_t item;
          item.not_before = 0;
          item.req = atomic(addr_of(line_at(400 + resets), 0), AmoAdd, Size4, operand_t'(9), '0);
          send_q.insert(far_req.valid ? 1 : 0, item);
          if (reset_victim_valid) begin
            item.req = atomic(addr_of(reset_victim, 0), AmoAdd, Size4, operand_t'(7), '0);
            send_q.insert(far_req.valid ? 1 : 0, item);
          end
        end
        resets++;
      end else if (reset_left != 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end
      if (rst_n) watch_outputs();
      home_events();
      drive();
    end

  // TEST CONTROL
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit idle();
    if (send_q.size() != 0 || model.open.num() != 0 || returns.size() != 0 || rdata_presented)
      return 1'b0;
    foreach (held[line]) if (held[line]) return 1'b0;
    foreach (waiters[line]) if (waiters[line].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_idle(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!idle() && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (!idle()) begin
      int unsigned held_count;
      held_count = 0;
      foreach (held[line]) if (held[line]) held_count++;
      fail($sformatf(
           "not idle %0d cycles on: %0d to send, %0d open, %0d lines held, %0d reads to return",
           limit,
           send_q.size(),
           model.open.num(),
           held_count,
           returns.size()
           ));
    end
  endtask

  // Waits until the read data of a line has been taken after the given cycle
  task automatic wait_rdata(line_addr_t line, longint after, output longint when);
    int unsigned waited;
    waited = 0;
    while (!(rdata_cycle.exists(
        line
    ) && rdata_cycle[line] >= after) && waited < 2000) begin
      wait_cycles(1);
      waited++;
    end
    if (rdata_cycle.exists(line) && rdata_cycle[line] >= after) when = rdata_cycle[line];
    else begin
      fail($sformatf("no read data for line %h within 2000 cycles", line));
      when = cycle;
    end
  endtask

  // The reset starts inside the cycle step, after the transfers of the last edge.
  task automatic reset_copy(int unsigned length, bit with_access);
    reset_access  = with_access;
    reset_request = length;
    while (reset_request != 0 || reset_left != 0) wait_cycles(1);
  endtask

  function automatic void final_compare();
    foreach (model.image[line]) model.final_line(line, mem_value(line), mem_poison[line]);
    model.final_open();
  endfunction

  function automatic void finish_test();
    final_compare();
    $display(
        "[%0d] %0d accepted, %0d answered, %0d answered by the home, %0d reads, %0d write-backs",
        cycle, model.accepted, model.answered, model.answered_by_home, reads, write_backs);
    $display(
        "[%0d] %0d line_wanted pulses, %0d bounds checked, longest %0d cycles, %0d accesses served",
        cycle, wanted_pulses, wanted_checked, wanted_max, plain_served);
    $display(
        "[%0d] %0d cycles with a read and a write-back, %0d of them on one line, %0d reads of held lines, at most %0d open on a line",
        cycle, both_same_cycle, same_line_same_cycle, read_of_held, reads_open_max);
    foreach (model.status_count[status])
    $display("[%0d] status %s: %0d", cycle, status.name(), model.status_count[status]);
    if (errors() == 0) $display("RESULT PASS %s", test_name);
    else
      $display(
          "RESULT FAIL: %0d errors, first: %s",
          errors(),
          tb_first_error != "" ? tb_first_error : model.first_error
      );
    $finish;
  endfunction

  // TESTS
  `include "tb_far_tests.svh"

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    model = new("far", node_of(socket_t'(1), AgentFarBase + 2));
    far_req.valid = 1'b0;
    far_req.flit = '0;
    far_rdata.valid = 1'b0;
    far_rdata.flit = '0;
    far_rsp.ready = 1'b0;
    far_rd.ready = 1'b0;
    far_wb.ready = 1'b0;
    started = 1'b1;
    run_test();
    wait_idle(DrainLimit);
    wait_cycles(20);
    finish_test();
  end
endmodule
