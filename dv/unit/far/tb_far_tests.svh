// EDGE OPERANDS
function automatic void edge_values(int unsigned bytes, ref operand_t values[$]);
  operand_t mask;
  mask = tb_far_ref::size_mask(bytes);
  values.delete();
  values.push_back('0);
  values.push_back(operand_t'(1));
  values.push_back(mask);
  values.push_back(mask >> 1);  // largest positive
  values.push_back((mask >> 1) + 1);  // most negative
  values.push_back(random_operand() & mask);
endfunction

// Bits above the size must be ignored
function automatic operand_t dirty(operand_t value, int unsigned bytes);
  return value | (random_operand() & ~tb_far_ref::size_mask(bytes));
endfunction

// Every operation at every size, each edge value in memory against each edge operand
task automatic test_ops();
  int unsigned index;
  operand_t values[$];
  index = 0;
  latency_min = 2;
  latency_max = 12;
  for (int size_log = 0; size_log <= 4; size_log++) begin
    int unsigned bytes;
    bytes = 1 << size_log;
    edge_values(bytes, values);
    for (int op = 0; op <= int'(AmoCas); op++) begin
      line_addr_t line;
      paddr_t addr;
      if (size_log == 4 && amo_op_e'(op) != AmoCas) continue;
      line = line_at(index++);
      // the top of the line for add, elsewhere a random aligned offset
      if (amo_op_e'(op) == AmoAdd) addr = addr_of(line, LineBytes - bytes);
      else addr = addr_of(line, ($urandom_range(63) / bytes) * bytes);
      foreach (values[m])
      foreach (values[o]) begin
        // a 16-byte value can only be placed by the home
        if (size_log == 4) begin
          wait_idle(DrainLimit);
          home_write(line, model.insert(mem_value(line), addr, bytes, values[m]), 1'b0);
        end else begin
          send(atomic(
               addr, AmoSwap, amo_size_e'(size_log), dirty(values[m], bytes), random_operand()));
        end
        if (amo_op_e'(op) == AmoCas) begin
          send(atomic(
               addr,
               AmoCas,
               amo_size_e'(size_log),
               dirty(
                   values[o], bytes
               ),
               dirty(
                   values[m] ^ operand_t'(1 << (o % 8)), bytes)
               ));
          // a miss in the top byte of the size only
          send(atomic(
               addr,
               AmoCas,
               amo_size_e'(size_log),
               dirty(
                   values[o], bytes
               ),
               dirty(
                   values[m] ^ (operand_t'(8'h80) << (bytes * 8 - 8)), bytes)
               ));
          send(atomic(
               addr, AmoCas, amo_size_e'(size_log), dirty(values[o], bytes), dirty(values[m], bytes)
               ));
        end else begin
          send(atomic(
               addr, amo_op_e'(op), amo_size_e'(size_log), dirty(values[o], bytes), random_operand()
               ));
        end
      end
      wait_cycles($urandom_range(40));
    end
  end
  wait_idle(DrainLimit);
  if (model.cas_hits == 0 || model.cas_misses == 0)
    fail("compare-and-swap never both hit and missed");
endtask

// Requests that must be refused without touching memory, between valid ones
task automatic test_errors();
  fab_op_e ops[$];
  int unsigned index;
  index = 0;
  ops = '{
      OpReadShared,
      OpReadUnique,
      OpReadNoSnoop,
      OpWriteNoSnoop,
      OpWriteUnique,
      OpWriteBack,
      OpEvict,
      OpLocked
  };

  // misaligned, every size
  for (int size_log = 1; size_log <= 4; size_log++)
    for (int offset = 1; offset < (1 << size_log); offset++) begin
      send(atomic(
           addr_of(
               line_at(100 + index++), offset + 16
           ),
           size_log == 4 ? AmoCas : AmoAdd,
           amo_size_e'(size_log),
           random_operand(),
           random_operand()
           ));
      send(random_atomic(line_at(0)));
    end
  // undefined operations and sizes
  for (int amo = int'(AmoCas) + 1; amo < 16; amo++)
    send(atomic(
         addr_of(
             line_at(100 + index++), 8
         ),
         amo_op_e'(amo),
         Size8,
         random_operand(),
         random_operand()
         ));
  for (int size_log = 5; size_log < 8; size_log++)
    send(atomic(
         addr_of(
             line_at(100 + index++), 0
         ),
         AmoAdd,
         amo_size_e'(size_log),
         random_operand(),
         random_operand()
         ));
  // 16-byte operations other than compare-and-swap
  for (int amo = 0; amo < int'(AmoCas); amo++) begin
    send(atomic(
         addr_of(
             line_at(100 + index++), 32
         ),
         amo_op_e'(amo),
         Size16,
         random_operand(),
         random_operand()
         ));
    send(random_atomic(line_at(1)));
  end
  // misaligned 16-byte operation other than compare-and-swap
  send(atomic(addr_of(line_at(100 + index++), 8), AmoAdd, Size16, random_operand(), random_operand()
       ));
  // other opcodes
  foreach (ops[i]) begin
    fab_req_t req;
    req = atomic(addr_of(line_at(100 + index++), 0), AmoAdd, Size4, random_operand(),
                 random_operand());
    req.op = ops[i];
    send(req);
    send(random_atomic(line_at(2)));
  end
  // the same refusals back to back on a line with a chain
  for (int i = 0; i < 16; i++) begin
    fab_req_t req;
    req = random_atomic(line_at(3));
    case (i % 4)
      0: req.amo = amo_op_e'(10 + i % 6);
      1: req.addr[0] = 1'b1;
      2: req.op = OpReadShared;
      default: begin
        req.size = Size16;
        req.amo = AmoXor;
        req.addr[3:0] = '0;
      end
    endcase
    if (req.size == Size1 && i % 4 == 1) req.size = Size2;
    send(req);
    send(random_atomic(line_at(3)));
  end
  wait_idle(DrainLimit);
  if (!model.status_count.exists(RspError) || !model.status_count.exists(RspUnsupported))
    fail("the refusals were not all answered");
endtask

// Random lines, operations, sizes and latencies with home events
task automatic random_mix(int unsigned count, int unsigned lines);
  for (int i = 0; i < lines; i++) event_pool.push_back(line_at(200 + i));
  for (int i = 0; i < count; i++) begin
    send(random_atomic(event_pool[$urandom_range(lines-1)]));
    if ($urandom_range(9) == 0) wait_cycles($urandom_range(6));
    while (send_q.size() > 32) wait_cycles(1);
  end
  wait_idle(DrainLimit);
endtask

task automatic test_random();
  latency_min = 2;
  latency_max = 40;
  rsp_ready_pct = 80;
  rd_ready_pct = 80;
  wb_ready_pct = 80;
  rdata_gap_pct = 20;
  req_gap_pct = 20;
  wanted_pct = 3;
  poison_permille = 3;
  scrub_permille = 4;
  random_mix(4000, 20);
  if (!model.status_count.exists(RspFaultPoison)) fail("no poisoned read was exercised");
  if (wanted_pulses == 0) fail("no line_wanted pulse was exercised");
endtask

task automatic test_backpressure();
  latency_min = 1;
  latency_max = 30;
  rsp_ready_pct = 25;
  rd_ready_pct = 35;
  wb_ready_pct = 30;
  rdata_gap_pct = 50;
  req_gap_pct = 30;
  wanted_pct = 2;
  random_mix(2500, 40);
endtask

// One atomic per cycle on distinct lines
task automatic test_rate();
  int unsigned count;
  longint span;
  count = 2000;
  latency_min = 16;
  latency_max = 16;
  for (int i = 0; i < count; i++) send(random_atomic(line_at(1000 + i)));
  measure = 1'b1;
  wait_idle(DrainLimit);
  measure = 1'b0;
  if (accept_cycles.size() != count) begin
    fail($sformatf("%0d of %0d atomics measured", accept_cycles.size(), count));
    return;
  end
  span = accept_cycles[$] - accept_cycles[0] + 1;
  $display("RATE distinct_lines atomics=%0d cycles=%0d per_cycle=%.3f", count, span,
           real'(count) / real'(span));
  if (span != count)
    fail($sformatf("%0d atomics on distinct lines took %0d cycles, not one per cycle", count, span
         ));
  if (both_same_cycle == 0) fail("no read and write-back were taken in one cycle");
endtask

// Back-to-back adds to one line, one every 2 cycles
task automatic test_chain();
  int unsigned count;
  int unsigned skip;
  longint accept_span;
  longint response_span;
  line_addr_t line;
  count = 1000;
  skip = 100;  // tracker fill while the first read is out
  latency_min = 16;
  latency_max = 16;
  line = line_at(5000);
  for (int i = 0; i < count; i++)
    send(atomic(addr_of(line, 8), AmoAdd, Size8, operand_t'(64'h0101_0101_0101_0101 + i), '0));
  measure = 1'b1;
  wait_idle(DrainLimit);
  measure = 1'b0;
  if (accept_cycles.size() != count || response_cycles.size() != count) begin
    fail($sformatf(
         "%0d accepts and %0d responses measured of %0d",
         accept_cycles.size(),
         response_cycles.size(),
         count
         ));
    return;
  end
  accept_span   = accept_cycles[count-1] - accept_cycles[skip];
  response_span = response_cycles[count-1] - response_cycles[0];
  $display(
      "RATE same_line atomics=%0d accept_cycles_per_atomic=%.3f response_cycles_per_atomic=%.3f",
      count, real'(accept_span) / real'(count - 1 - skip), real'(response_span) / real'(count - 1));
  if (accept_span > 2 * (count - 1 - skip) || response_span > 2 * (count - 1))
    fail("back-to-back adds to one line ran slower than one every 2 cycles");
endtask

// An atomic arriving around the cycle its line's chain closes
task automatic test_close();
  int unsigned index;
  index = 0;
  latency_min = 8;
  latency_max = 8;

  // close forced by line_wanted one cycle after the read data
  for (int offset = -4; offset <= 10; offset++) begin
    line_addr_t line;
    longint data_at;
    longint start;
    line  = line_at(6000 + index++);
    start = cycle;
    send(atomic(addr_of(line, 0), AmoAdd, Size8, operand_t'(1), '0));
    send(atomic(addr_of(line, 0), AmoAdd, Size8, operand_t'(16), '0));
    wait_rdata(line, start, data_at);
    wait_cycles(1);
    plain_access(line);
    send(atomic(addr_of(line, 0), AmoAdd, Size8, operand_t'(256), '0), data_at + 1 + offset);
    send(atomic(addr_of(line, 0), AmoXor, Size8, operand_t'(64'hff00), '0), data_at + 2 + offset);
    wait_idle(DrainLimit);
  end

  // close because nothing waits
  for (int offset = 0; offset <= 14; offset++) begin
    line_addr_t line;
    longint data_at;
    longint start;
    line  = line_at(6000 + index++);
    start = cycle;
    send(atomic(addr_of(line, 4), AmoAdd, Size4, operand_t'(3), '0));
    wait_rdata(line, start, data_at);
    send(atomic(addr_of(line, 4), AmoAdd, Size4, operand_t'(5), '0), data_at + offset);
    send(atomic(addr_of(line, 4), AmoSmax, Size4, operand_t'(32'h8000_0000), '0), data_at + offset);
    wait_idle(DrainLimit);
  end

  // a stream of adds while other accesses keep arriving for the line
  begin
    line_addr_t line;
    line = line_at(6000 + index++);
    for (int i = 0; i < 400; i++)
    send(atomic(addr_of(line, 16), AmoAdd, Size2, operand_t'(i + 1), '0));
    for (int i = 0; i < 20; i++) begin
      wait_cycles(30);
      plain_access(line);
    end
    wait_idle(DrainLimit);
  end
  if (wanted_checked == 0) fail("no write-back bound after line_wanted was measured");
  if (plain_served == 0) fail("no access waited behind a chain");
  $display("RATE wanted_to_write_back longest=%0d bound=%0d", wanted_max, WantedBound);
endtask

// A read and a write-back in one cycle, on distinct lines and on one line
task automatic test_same_cycle();
  int unsigned index;
  index = 0;
  latency_min = 16;
  latency_max = 16;
  for (int i = 0; i < 600; i++) send(random_atomic(line_at(7000 + i)));
  wait_idle(DrainLimit);
  // one line whose atomics are spaced so that chains close and reopen
  for (int gap = 1; gap <= 24; gap++) begin
    line_addr_t line;
    line = line_at(8000 + gap);
    for (int i = 0; i < 12; i++)
    send(atomic(addr_of(line, 0), AmoAdd, Size8, operand_t'(gap * 100 + i), '0), cycle + i * gap);
    wait_idle(DrainLimit);
  end
  if (both_same_cycle < 100)
    fail($sformatf("only %0d cycles carried a read and a write-back together", both_same_cycle));
endtask

// Reset of the copy in mid-traffic, with an atomic waiting in the first cycle after it
task automatic test_reset();
  latency_min = 4;
  latency_max = 30;
  rsp_ready_pct = 70;
  wanted_pct = 2;
  for (int i = 0; i < 24; i++) event_pool.push_back(line_at(300 + i));
  for (int round = 0; round < 4; round++) begin
    int unsigned waited;
    bit found;
    for (int i = 0; i < 200; i++) send(random_atomic(event_pool[$urandom_range(23)]));
    waited = 0;
    found  = 1'b0;
    while (!found && waited < 5000) begin
      wait_cycles(1);
      waited++;
      foreach (held[line]) if (held[line] && model.open.num() != 0) found = 1'b1;
      if (found && $urandom_range(3) != 0) found = 1'b0;
    end
    reset_copy(1 + $urandom_range(4) + (round == 0 ? 0 : 3), 1'b1);
    if (!reset_victim_valid) begin
      fail("no chain was open at the reset");
      continue;
    end
    wait_idle(DrainLimit);
    if (!mem_poison[reset_victim])
      fail($sformatf("line %h held at the reset was not poisoned", reset_victim));
    // the home repairs the line and the next atomic succeeds
    home_write(reset_victim, {16{$urandom}}, 1'b0);
    send(atomic(addr_of(reset_victim, 0), AmoAdd, Size4, operand_t'(11), '0));
    wait_idle(DrainLimit);
  end
  if (model.answered_by_home == 0) fail("the reset found no open atomic");
endtask

task automatic run_test();
  case (test_name)
    "ops": test_ops();
    "errors": test_errors();
    "random": test_random();
    "backpressure": test_backpressure();
    "rate": test_rate();
    "chain": test_chain();
    "close": test_close();
    "same_cycle": test_same_cycle();
    "reset": test_reset();
    default: fail($sformatf("unknown test %s", test_name));
  endcase
endtask
