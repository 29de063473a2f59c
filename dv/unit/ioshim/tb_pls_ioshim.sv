`timescale 1ns / 1ps

module tb_pls_ioshim;
  import pls_pkg::*;

  // LIMITS
  localparam int unsigned WatchdogCycles = 60000;
  localparam int unsigned StampWindow = 100;  // below the 128 unconsumed stamps allowed
  localparam int unsigned AckBound = 64;
  localparam int unsigned ExecBound = 64;
  localparam int unsigned FlushBound = 2000;
  localparam int unsigned DrainBound = 6000;
  localparam int unsigned MaxTgtReads = 8;
  localparam int unsigned DeviceTags = 32;
  localparam int unsigned StampTop = 65535;  // last stamp before the wrap
  localparam int unsigned NumRequesterNodes = 4;
  localparam node_t ShimNode = '{socket: 2'd1, agent: 5'd18};
  localparam node_t ExecNode = '{socket: 2'd1, agent: 5'd24};
  localparam node_t HomeNode = '{socket: 2'd1, agent: 5'd20};

  typedef enum int {
    KindP,
    KindNp,
    KindCpl
  } kind_e;

  // Inbound record states, in link order
  typedef enum int {
    StDevice,     // at the root port, not accepted
    StAccepted,   // inside the shim
    StForwarded,  // in the fabric (P, NP)
    StCompleted,  // fabric completion seen (P, NP)
    StDone,       // consumed (NP data returned, CPL delivered)
    StVoid        // lost or made stale by a reset
  } state_e;

  // MMIO request states
  typedef enum int {
    RqQueued,
    RqAccepted,
    RqSent,
    RqCompleted,  // device completion accepted by the shim
    RqDone,
    RqVoid
  } rq_state_e;

  typedef struct {
    tag_t            tag;
    longint unsigned due;
    line_t           data;
    logic            poison;
  } fab_cpl_t;

  typedef struct {
    int              rq;
    longint unsigned due;
  } dev_sched_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT
  node_t  node = ShimNode;
  timer_t settle_time = 20'd40;

  pls_chan_if #(.T(pcie_tlp_t)) rp_in_p ();
  pls_chan_if #(.T(pcie_tlp_t)) rp_in_np ();
  pls_chan_if #(.T(pcie_tlp_t)) rp_in_cpl ();
  pls_chan_if #(.T(pcie_tlp_t)) rp_out_p ();
  pls_chan_if #(.T(pcie_tlp_t)) rp_out_np ();
  pls_chan_if #(.T(pcie_tlp_t)) rp_out_cpl ();
  pls_chan_if #(.T(fab_req_t)) fb_req ();
  pls_chan_if #(.T(fab_rsp_t)) fb_rsp ();
  pls_chan_if #(.T(fab_data_t)) fb_din ();
  pls_chan_if #(.T(fab_req_t)) fb_tgt ();
  pls_chan_if #(.T(fab_rsp_t)) fb_tgt_rsp ();
  pls_chan_if #(.T(fab_data_t)) fb_tgt_data ();
  pls_stop_if stop_port ();

  pls_ioshim dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .node       (node),
      .settle_time(settle_time),
      .rp_in_p    (rp_in_p),
      .rp_in_np   (rp_in_np),
      .rp_in_cpl  (rp_in_cpl),
      .rp_out_p   (rp_out_p),
      .rp_out_np  (rp_out_np),
      .rp_out_cpl (rp_out_cpl),
      .fb_req     (fb_req),
      .fb_rsp     (fb_rsp),
      .fb_din     (fb_din),
      .fb_tgt     (fb_tgt),
      .fb_tgt_rsp (fb_tgt_rsp),
      .fb_tgt_data(fb_tgt_data),
      .stop       (stop_port)
  );

  // RUN STATE
  string test_name = "order";
  int unsigned seed = 1;
  longint unsigned cycle = 0;
  int unsigned since_reset = 0;
  bit reset_prev = 1'b1;
  bit power_on = 1'b1;

  // Knobs, in percent per cycle
  bit traffic_on = 1'b0;
  bit reads_on = 1'b1;
  bit strict_order = 1'b0;
  bit cpl_hold = 1'b0;
  bit reads_during_stop = 1'b0;
  bit np_sink_blocked = 1'b0;  // device takes no MMIO read
  int unsigned p_rate = 20;
  int unsigned np_rate = 10;
  int unsigned rd_rate = 6;
  int unsigned wr_rate = 6;
  int unsigned zero_len_pct = 20;
  int unsigned sink_ready_pct = 60;
  int unsigned fab_lat_min = 1;
  int unsigned fab_lat_max = 20;
  int unsigned dev_lat_min = 1;
  int unsigned dev_lat_max = 20;

  // INBOUND MODEL
  kind_e in_kind[int];
  state_e in_state[int];
  pcie_tlp_t in_tlp[int];
  int in_rq[int];  // CPL: the MMIO read it answers
  line_t in_rdata[int];  // NP: fabric data
  bit in_rpoison[int];  // NP: fabric data poisoned
  bit in_rsp_error[int];  // NP: answered by a response instead of data
  bit open_idx[int];  // unconsumed link indices
  bit p_open[int];  // P neither completed nor void
  int p_pend[$];  // P not yet forwarded, link order
  int np_pend[$];
  int next_idx = 0;
  int fb_order[$];  // link indices in the order they entered the fabric
  int dev_p_q[$];
  int dev_np_q[$];
  int dev_cpl_q[$];
  bit dev_cpl_presenting = 1'b0;
  longint unsigned dev_cpl_since = 0;
  bit dev_tag_busy[DeviceTags];
  int dev_np_by_tag[int];

  // FABRIC MODEL
  fab_cpl_t fab_rsp_pend[$];
  fab_cpl_t fab_din_pend[$];
  bit fab_rsp_cur_valid = 1'b0;
  fab_cpl_t fab_rsp_cur;
  bit fab_din_cur_valid = 1'b0;
  fab_cpl_t fab_din_cur;
  int fab_tag_idx[int];  // live shim tags
  int fab_tag_stale[int];  // shim tags forwarded before a reset, value is a count

  // MMIO MODEL
  fab_req_t rq_flit[int];
  rq_state_e rq_state[int];
  bit rq_exec[int];
  bit rq_expired[int];  // executor read outstanding in an open cycle
  bit rq_write[int];
  bit rq_other[int];  // neither a read nor a write, answered RspError
  tag_t rq_shim_tag[int];
  int rq_cpl_idx[int];
  longint unsigned rq_sent_cycle[int];
  longint unsigned rq_cpl_cycle[int];
  longint unsigned rq_accept_cycle[int];
  int rq_wr_before[int];
  int rq_by_key[int];
  int rq_next = 0;
  int tgt_q[$];
  int out_wr_q[$];
  int out_rd_q[$];
  int rd_by_shim_tag[int];
  int writes_accepted = 0;
  int writes_sent = 0;
  dev_sched_t dev_sched[$];
  int stale_dev_cpls = 0;
  tag_t req_tag_next[NumRequesterNodes];

  // STOP AND FLUSH MODEL
  bit stop_d1 = 1'b0;
  bit stop_d2 = 1'b0;
  bit ack_d1 = 1'b0;
  bit flush_d1 = 1'b0;
  bit allow_hist[3];
  int push_hist[3];
  bit fb_req_pending = 1'b0;
  int drained_run = 0;
  int flush_run = 0;
  int debt_limit = -1;
  longint unsigned ack_rise_cycle = 0;
  int acks_seen = 0;
  int debt_deliveries = 0;
  int clean_exec_deliveries = 0;
  int late_exec_drops = 0;
  int flush_done_seen = 0;

  // Output hold tracking
  bit
      hold_rp_out_p,
      hold_rp_out_np,
      hold_rp_out_cpl,
      hold_fb_req,
      hold_fb_tgt_rsp,
      hold_fb_tgt_data;
  pcie_tlp_t prev_rp_out_p, prev_rp_out_np, prev_rp_out_cpl;
  fab_req_t prev_fb_req;
  fab_rsp_t prev_fb_tgt_rsp;
  fab_data_t prev_fb_tgt_data;

  // FAILURE
  bit failed = 1'b0;

  function automatic void fail(string reason);
    if (failed) return;
    failed = 1'b1;
    $display("RESULT FAIL: cycle %0d: %s", cycle, reason);
    $finish;
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int i = 0; i < LineW / 32; i++) line[i*32+:32] = $urandom;
    return line;
  endfunction

  function automatic paddr_t random_line_addr();
    paddr_t addr;
    addr = {$urandom, $urandom};
    addr[LineOffsetW-1:0] = '0;
    return addr;
  endfunction

  function automatic bit masked_equal(line_t a, line_t b, line_be_t byte_en);
    for (int i = 0; i < LineBytes; i++) if (byte_en[i] && a[i*8+:8] != b[i*8+:8]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int key_of(node_t src, tag_t tag);
    return int'({src, tag});
  endfunction

  // LINK ORDER HELPERS
  function automatic int oldest_open();
    int idx;
    if (open_idx.first(idx) == 1) return idx;
    return next_idx;
  endfunction

  function automatic bit window_ok();
    return (next_idx - oldest_open()) < int'(StampWindow);
  endfunction

  function automatic bit p_open_below(int idx);
    int first_p;
    if (p_open.first(first_p) == 1) return first_p < idx;
    return 1'b0;
  endfunction

  function automatic void consume(int idx);
    if (open_idx.exists(idx)) open_idx.delete(idx);
  endfunction

  function automatic int new_tlp(kind_e kind);
    int idx;
    pcie_tlp_t tlp;
    idx = next_idx++;
    tlp = '0;
    tlp.stamp = stamp_t'(idx);
    tlp.addr = random_line_addr();
    tlp.byte_en = {$urandom, $urandom};
    if (tlp.byte_en == '0) tlp.byte_en[0] = 1'b1;
    tlp.data = random_line();
    in_kind[idx] = kind;
    in_state[idx] = StDevice;
    in_tlp[idx] = tlp;
    open_idx[idx] = 1'b1;
    return idx;
  endfunction

  function automatic void device_post();
    int idx;
    idx = new_tlp(KindP);
    in_tlp[idx].byte_en = {$urandom, $urandom};
    if (in_tlp[idx].byte_en == '0) in_tlp[idx].byte_en[LineBytes-1] = 1'b1;
    p_open[idx] = 1'b1;
    p_pend.push_back(idx);
    dev_p_q.push_back(idx);
  endfunction

  function automatic bit device_read();
    int idx;
    int tag;
    tag = -1;
    for (int i = 0; i < int'(DeviceTags); i++) if (!dev_tag_busy[i]) tag = i;
    if (tag < 0) return 1'b0;
    idx = new_tlp(KindNp);
    in_tlp[idx].tag = tag_t'(tag);
    in_tlp[idx].byte_en = '1;
    dev_tag_busy[tag] = 1'b1;
    dev_np_by_tag[tag] = idx;
    np_pend.push_back(idx);
    dev_np_q.push_back(idx);
    return 1'b1;
  endfunction

  function automatic void device_complete(int rq);
    int idx;
    idx = new_tlp(KindCpl);
    in_tlp[idx].tag = rq_shim_tag[rq];
    in_tlp[idx].error = chance(10);
    in_rq[idx] = rq;
    if (rq_state[rq] != RqVoid) rq_cpl_idx[rq] = idx;
    dev_cpl_q.push_back(idx);
  endfunction

  // MMIO REQUESTS FROM THE FABRIC
  function automatic int tgt_request(bit is_write, bit exec, bit zero_len);
    int rq;
    int requester;
    fab_req_t req;
    node_t src;
    requester = $urandom % NumRequesterNodes;
    src = exec ? ExecNode : node_t'({2'(requester), 5'(requester * 3)});
    req = '0;
    req.op = is_write ? OpWriteNoSnoop : OpReadNoSnoop;
    if (!exec && chance(10)) req.op = is_write ? OpWriteUnique : OpReadShared;
    req.attr = AttrMmio;
    req.addr = random_line_addr() | paddr_t'($urandom % 8 * 8);
    req.src = src;
    req.byte_en = zero_len ? '0 : line_be_t'({$urandom, $urandom});
    if (!zero_len && req.byte_en == '0) req.byte_en[3] = 1'b1;
    req.data = is_write ? random_line() : '0;
    for (int i = 0; i < int'(NumTags); i++) begin
      req.tag = exec ? tag_t'(req_tag_next[0]) : req_tag_next[requester];
      if (exec) req_tag_next[0]++;
      else req_tag_next[requester]++;
      if (!rq_by_key.exists(key_of(req.src, req.tag))) break;
    end
    if (rq_by_key.exists(key_of(req.src, req.tag))) return -1;
    rq = rq_next++;
    rq_flit[rq] = req;
    rq_state[rq] = RqQueued;
    rq_exec[rq] = exec;
    rq_write[rq] = is_write;
    rq_other[rq] = 1'b0;
    rq_by_key[key_of(req.src, req.tag)] = rq;
    tgt_q.push_back(rq);
    return rq;
  endfunction

  // An opcode that is neither a read nor a write
  function automatic void tgt_other();
    int rq;
    rq = tgt_request(1'b1, 1'b0, 1'b0);
    if (rq < 0) return;
    case ($urandom % 3)
      0: rq_flit[rq].op = OpAtomic;
      1: rq_flit[rq].op = OpReadUnique;
      default: rq_flit[rq].op = OpLocked;
    endcase
    rq_other[rq] = 1'b1;
  endfunction

  function automatic int reads_outstanding(bit exec_only, bit non_exec_only);
    int count;
    count = 0;
    foreach (rq_state[rq])
    if (!rq_write[rq] && rq_state[rq] inside {RqQueued, RqAccepted, RqSent, RqCompleted})
      if ((!exec_only || rq_exec[rq]) && (!non_exec_only || !rq_exec[rq])) count++;
    return count;
  endfunction

  // Non-executor MMIO reads that the shim knows of and has not completed
  function automatic bit non_exec_read_open();
    foreach (rq_state[rq])
    if (!rq_write[rq] && !rq_exec[rq] && rq_state[rq] inside {RqAccepted, RqSent, RqCompleted})
      return 1'b1;
    return 1'b0;
  endfunction

  // Highest link index of a non-executor completion presented or waiting in the shim
  function automatic int push_limit();
    int limit;
    limit = -1;
    foreach (rq_state[rq])
    if (!rq_write[rq] && !rq_exec[rq] && rq_state[rq] == RqCompleted && rq_cpl_idx[rq] > limit)
      limit = rq_cpl_idx[rq];

    // A completion pushes from the cycle the device presents it, before the
    // shim takes it
    if (dev_cpl_presenting && !rq_exec[in_rq[dev_cpl_q[0]]] && dev_cpl_q[0] > limit)
      limit = dev_cpl_q[0];
    return limit;
  endfunction

  function automatic string open_reads();
    string text;
    text = "";
    foreach (rq_state[rq])
    if (!rq_write[rq] && !rq_exec[rq] && rq_state[rq] inside {RqAccepted, RqSent, RqCompleted})
      text = {
        text,
        $sformatf(" read %0d state %0d accepted at %0d", rq, rq_state[rq], rq_accept_cycle[rq])
      };
    return text;
  endfunction

  // A read accepted in the cycle the ack was decided counts as one arriving after the ack
  function automatic bit model_drained();
    foreach (in_state[idx]) if (in_state[idx] == StForwarded) return 1'b0;
    foreach (rq_state[rq])
    if (!rq_write[rq] && !rq_exec[rq] && rq_state[rq] inside {RqAccepted, RqSent, RqCompleted} &&
          !(rq_state[rq] == RqAccepted && rq_accept_cycle[rq] + 1 == cycle))
      return 1'b0;
    if (fb_req_pending) return 1'b0;
    return since_reset >= settle_time;
  endfunction

  function automatic int held_posts();
    int count;
    count = 0;
    foreach (p_pend[i]) if (in_state[p_pend[i]] inside {StDevice, StAccepted}) count++;
    return count;
  endfunction

  // RESET OF THE SHIM SIDE
  function automatic void model_reset();
    foreach (in_state[idx]) begin
      if (in_state[idx] == StAccepted || in_state[idx] == StForwarded ||
          (in_state[idx] == StCompleted && in_kind[idx] == KindNp)) begin
        if (in_kind[idx] == KindNp) begin
          dev_tag_busy[in_tlp[idx].tag] = 1'b0;
          dev_np_by_tag.delete(int'(in_tlp[idx].tag));
        end
        in_state[idx] = StVoid;
        consume(idx);
        if (p_open.exists(idx)) p_open.delete(idx);
      end
    end
    foreach (fab_tag_idx[tag]) begin
      if (fab_tag_stale.exists(tag)) fab_tag_stale[tag]++;
      else fab_tag_stale[tag] = 1;
    end
    fab_tag_idx.delete();
    for (int i = p_pend.size() - 1; i >= 0; i--)
    if (in_state[p_pend[i]] == StVoid) p_pend.delete(i);
    for (int i = np_pend.size() - 1; i >= 0; i--)
    if (in_state[np_pend[i]] == StVoid) np_pend.delete(i);
    foreach (rq_state[rq]) begin
      if (rq_state[rq] inside {RqAccepted, RqSent, RqCompleted}) begin
        rq_state[rq] = RqVoid;
        rq_by_key.delete(key_of(rq_flit[rq].src, rq_flit[rq].tag));
      end
    end
    foreach (dev_cpl_q[i]) begin
      if (in_state[dev_cpl_q[i]] == StDevice && rq_state[in_rq[dev_cpl_q[i]]] == RqVoid)
        stale_dev_cpls++;
    end
    foreach (dev_sched[i]) if (rq_state[dev_sched[i].rq] == RqVoid) stale_dev_cpls++;
    rd_by_shim_tag.delete();
    out_wr_q.delete();
    out_rd_q.delete();
    writes_accepted = writes_sent;
    debt_limit = -1;
    fb_req_pending = 1'b0;
    drained_run = 0;
    flush_run = 0;
  endfunction

  // OUTPUT HANDSHAKES
  task automatic take_fb_req();
    fab_req_t req;
    int idx;
    req = fb_req.flit;
    if (req.src != ShimNode) fail($sformatf("fb_req src %0h is not the shim node", req.src));
    if (since_reset < settle_time) fail("fabric tag handed out before the settle time");
    if (fab_tag_idx.exists(int'(req.tag)))
      fail($sformatf("fb_req tag %0d already outstanding", req.tag));
    if (fab_tag_stale.exists(int'(req.tag)))
      fail($sformatf("fb_req tag %0d reused before the pre-reset completion returned", req.tag));
    if (req.op == OpWriteUnique) begin
      if (p_pend.size() == 0) fail("fb_req write with no posted write pending");
      idx = p_pend.pop_front();
      if (in_state[idx] != StAccepted)
        fail($sformatf("posted write stamp %0d forwarded before it was accepted", idx));
      if (req.addr != in_tlp[idx].addr || req.byte_en != in_tlp[idx].byte_en || !masked_equal(
              req.data, in_tlp[idx].data, req.byte_en
          ) || req.poison != in_tlp[idx].poison)
        fail($sformatf("posted write out of stamp order or altered, expected link index %0d", idx));
    end else if (req.op == OpReadShared) begin
      if (np_pend.size() == 0) fail("fb_req read with no non-posted request pending");
      idx = np_pend.pop_front();
      if (in_state[idx] != StAccepted)
        fail($sformatf("non-posted request %0d forwarded before it was accepted", idx));
      if (req.addr != in_tlp[idx].addr)
        fail($sformatf(
             "non-posted request out of stamp order or altered, expected link index %0d", idx));
      if (p_open_below(idx))
        fail($sformatf(
             "non-posted request %0d forwarded before an earlier posted write completed", idx));
      consume(idx);
    end else begin
      fail($sformatf("fb_req with unexpected opcode %0d", req.op));
    end
    in_state[idx] = StForwarded;
    fb_order.push_back(idx);
    fab_tag_idx[int'(req.tag)] = idx;
    if (req.op == OpWriteUnique) begin
      fab_rsp_pend.push_back('{req.tag, cycle + urange(fab_lat_min, fab_lat_max), '0, 1'b0});
    end else begin
      in_rdata[idx] = random_line();
      in_rpoison[idx] = chance(10);
      in_rsp_error[idx] = chance(5);
      if (in_rsp_error[idx])
        fab_rsp_pend.push_back('{req.tag, cycle + urange(fab_lat_min, fab_lat_max), '0, 1'b0});
      else
        fab_din_pend.push_back('{req.tag, cycle + urange(fab_lat_min, fab_lat_max), in_rdata[idx],
                               in_rpoison[idx]});
    end
  endtask

  task automatic take_rp_out_p();
    int rq;
    pcie_tlp_t tlp;
    tlp = rp_out_p.flit;
    if (out_wr_q.size() == 0) fail("rp_out_p with no MMIO write pending");
    if (tlp.stamp != '0 || tlp.tag != '0) fail("rp_out_p carries a stamp or tag");
    rq = out_wr_q.pop_front();
    if (tlp.addr != rq_flit[rq].addr || tlp.byte_en != rq_flit[rq].byte_en || !masked_equal(
            tlp.data, rq_flit[rq].data, tlp.byte_en
        ))
      fail($sformatf("MMIO write %0d out of order or altered on rp_out_p", rq));
    rq_state[rq] = RqSent;
    rq_sent_cycle[rq] = cycle;
    writes_sent++;
  endtask

  task automatic take_rp_out_np();
    int rq;
    pcie_tlp_t tlp;
    tlp = rp_out_np.flit;
    if (out_rd_q.size() == 0) fail("rp_out_np with no MMIO read pending");
    if (tlp.stamp != '0) fail("rp_out_np carries a stamp");
    if (since_reset < settle_time) fail("MMIO read tag handed out before the settle time");
    rq = out_rd_q.pop_front();
    if (tlp.addr != rq_flit[rq].addr || tlp.byte_en != rq_flit[rq].byte_en)
      fail($sformatf("MMIO read %0d out of order or altered on rp_out_np", rq));
    if (writes_sent < rq_wr_before[rq])
      fail($sformatf("MMIO read %0d sent ahead of an earlier MMIO write", rq));
    if (rd_by_shim_tag.exists(int'(tlp.tag)))
      fail($sformatf("rp_out_np tag %0d already outstanding", tlp.tag));
    rq_state[rq] = RqSent;
    if (rq_exec[rq] && !stop_port.stop) rq_expired[rq] = 1'b1;
    rq_shim_tag[rq] = tlp.tag;
    rq_sent_cycle[rq] = cycle;
    rd_by_shim_tag[int'(tlp.tag)] = rq;
    dev_sched.push_back('{rq, cycle + urange(dev_lat_min, dev_lat_max)});
  endtask

  task automatic take_rp_out_cpl();
    pcie_tlp_t tlp;
    int idx;
    tlp = rp_out_cpl.flit;
    if (!dev_np_by_tag.exists(int'(tlp.tag)))
      fail($sformatf("rp_out_cpl for device tag %0d with no read outstanding", tlp.tag));
    idx = dev_np_by_tag[int'(tlp.tag)];
    if (in_state[idx] != StCompleted)
      fail($sformatf("rp_out_cpl for device tag %0d before its fabric data", tlp.tag));
    if (tlp.stamp != '0 || tlp.addr != '0) fail("rp_out_cpl carries a stamp or address");
    if (tlp.error != in_rsp_error[idx])
      fail($sformatf(
           "rp_out_cpl error %0b for device tag %0d, expected %0b",
           tlp.error,
           tlp.tag,
           in_rsp_error[idx]
           ));
    if (tlp.poison != (!in_rsp_error[idx] && in_rpoison[idx]))
      fail($sformatf("rp_out_cpl poison %0b for device tag %0d", tlp.poison, tlp.tag));
    if (!in_rsp_error[idx] && !masked_equal(tlp.data, in_rdata[idx], in_tlp[idx].byte_en))
      fail($sformatf("rp_out_cpl data mismatch for device tag %0d", tlp.tag));
    in_state[idx] = StDone;
    dev_tag_busy[tlp.tag] = 1'b0;
    dev_np_by_tag.delete(int'(tlp.tag));
  endtask

  task automatic take_fb_tgt_rsp();
    fab_rsp_t rsp;
    int key;
    int rq;
    rsp = fb_tgt_rsp.flit;
    key = key_of(rsp.dst, rsp.tag);
    if (!rq_by_key.exists(key))
      fail($sformatf("fb_tgt_rsp to %0h tag %0d matches no MMIO write", rsp.dst, rsp.tag));
    rq = rq_by_key[key];
    if (rsp.src != ShimNode) fail($sformatf("fb_tgt_rsp src %0h is not the shim node", rsp.src));
    if (!rq_write[rq]) fail($sformatf("fb_tgt_rsp answers MMIO read %0d", rq));
    if (rq_other[rq]) begin
      if (rsp.status != RspError)
        fail($sformatf("opcode %0d on fb_tgt answered status %0d", rq_flit[rq].op, rsp.status));
    end else begin
      if (rq_state[rq] != RqSent)
        fail($sformatf("MMIO write %0d answered before it was sent on rp_out_p", rq));
      if (rsp.status != RspOk)
        fail($sformatf("MMIO write %0d answered status %0d", rq, rsp.status));
    end
    rq_state[rq] = RqDone;
    rq_by_key.delete(key);
  endtask

  task automatic take_fb_tgt_data();
    fab_data_t data;
    int key;
    int rq;
    int idx;
    bit want_debt;
    data = fb_tgt_data.flit;
    key  = key_of(data.dst, data.tag);
    if (!rq_by_key.exists(key))
      fail($sformatf("fb_tgt_data to %0h tag %0d matches no MMIO read", data.dst, data.tag));
    rq = rq_by_key[key];
    if (rq_write[rq]) fail($sformatf("fb_tgt_data answers MMIO write %0d", rq));
    if (rq_state[rq] != RqCompleted)
      fail($sformatf("MMIO read %0d delivered before the device completed it", rq));
    idx = rq_cpl_idx[rq];
    if (data.kind != DataRead) fail($sformatf("MMIO read %0d delivered with kind DataSnoop", rq));
    if (!masked_equal(data.data, in_tlp[idx].data, rq_flit[rq].byte_en))
      fail($sformatf("MMIO read %0d data mismatch", rq));
    if (data.poison != in_tlp[idx].error)
      fail($sformatf(
           "MMIO read %0d poison %0b, device error %0b", rq, data.poison, in_tlp[idx].error));
    if (rq_exec[rq]) begin
      want_debt = p_open_below(idx);
      if (data.debt != want_debt)
        fail($sformatf("executor completion %0d debt %0b, expected %0b", rq, data.debt, want_debt));
      if (want_debt) begin
        debt_deliveries++;
        if (idx > debt_limit) debt_limit = idx;
      end else begin
        clean_exec_deliveries++;
      end
    end else begin
      if (data.debt) fail($sformatf("core completion %0d carries debt", rq));
      if (p_open_below(idx))
        fail($sformatf("completion %0d (link index %0d) passed an earlier posted write", rq, idx));
    end
    in_state[idx] = StDone;
    consume(idx);
    rq_state[rq] = RqDone;
    rq_by_key.delete(key);
  endtask

  // INPUT HANDSHAKES
  task automatic give_rp_in(kind_e kind);
    int idx;
    case (kind)
      KindP:  idx = dev_p_q.pop_front();
      KindNp: idx = dev_np_q.pop_front();
      default: begin
        idx = dev_cpl_q.pop_front();
        dev_cpl_presenting = 1'b0;
      end
    endcase
    if (kind == KindCpl) begin
      if (rq_state[in_rq[idx]] == RqVoid) begin
        stale_dev_cpls--;
        in_state[idx] = StVoid;
        consume(idx);
        return;
      end
      if (rq_expired[in_rq[idx]]) begin
        in_state[idx] = StDone;
        consume(idx);
        rq_state[in_rq[idx]] = RqDone;
        rq_by_key.delete(key_of(rq_flit[in_rq[idx]].src, rq_flit[in_rq[idx]].tag));
        rd_by_shim_tag.delete(int'(in_tlp[idx].tag));
        late_exec_drops++;
        return;
      end
      rq_state[in_rq[idx]] = RqCompleted;
      rq_cpl_cycle[in_rq[idx]] = cycle;
      rd_by_shim_tag.delete(int'(in_tlp[idx].tag));
    end
    in_state[idx] = StAccepted;
  endtask

  task automatic give_fb_rsp();
    int tag;
    int idx;
    tag = int'(fab_rsp_cur.tag);
    fab_rsp_cur_valid = 1'b0;
    if (fab_tag_stale.exists(tag)) begin
      if (--fab_tag_stale[tag] == 0) fab_tag_stale.delete(tag);
      return;
    end
    idx = fab_tag_idx[tag];
    fab_tag_idx.delete(tag);
    in_state[idx] = StCompleted;
    if (in_kind[idx] == KindNp) return;
    p_open.delete(idx);
    consume(idx);
  endtask

  task automatic give_fb_din();
    int tag;
    int idx;
    tag = int'(fab_din_cur.tag);
    fab_din_cur_valid = 1'b0;
    if (fab_tag_stale.exists(tag)) begin
      if (--fab_tag_stale[tag] == 0) fab_tag_stale.delete(tag);
      return;
    end
    idx = fab_tag_idx[tag];
    fab_tag_idx.delete(tag);
    in_state[idx] = StCompleted;
  endtask

  task automatic give_fb_tgt();
    int rq;
    rq = tgt_q.pop_front();
    rq_state[rq] = RqAccepted;
    rq_accept_cycle[rq] = cycle;
    if (rq_other[rq]) return;
    if (rq_write[rq]) begin
      out_wr_q.push_back(rq);
      writes_accepted++;
    end else begin
      rq_wr_before[rq] = writes_accepted;
      out_rd_q.push_back(rq);
    end
  endtask

  // CHECKS ON EVERY EDGE
  task automatic check_reset_transfers();
    if (rp_in_p.valid && rp_in_p.ready) fail("rp_in_p transfer during reset");
    if (rp_in_np.valid && rp_in_np.ready) fail("rp_in_np transfer during reset");
    if (rp_in_cpl.valid && rp_in_cpl.ready) fail("rp_in_cpl transfer during reset");
    if (fb_rsp.valid && fb_rsp.ready) fail("fb_rsp transfer during reset");
    if (fb_din.valid && fb_din.ready) fail("fb_din transfer during reset");
    if (fb_tgt.valid && fb_tgt.ready) fail("fb_tgt transfer during reset");
    if (rp_out_p.valid && rp_out_p.ready) fail("rp_out_p transfer during reset");
    if (rp_out_np.valid && rp_out_np.ready) fail("rp_out_np transfer during reset");
    if (rp_out_cpl.valid && rp_out_cpl.ready) fail("rp_out_cpl transfer during reset");
    if (fb_req.valid && fb_req.ready) fail("fb_req transfer during reset");
    if (fb_tgt_rsp.valid && fb_tgt_rsp.ready) fail("fb_tgt_rsp transfer during reset");
    if (fb_tgt_data.valid && fb_tgt_data.ready) fail("fb_tgt_data transfer during reset");
  endtask

  task automatic check_holds();
    if (hold_rp_out_p && !(rp_out_p.valid && rp_out_p.flit == prev_rp_out_p))
      fail("rp_out_p dropped valid or changed its flit before ready");
    if (hold_rp_out_np && !(rp_out_np.valid && rp_out_np.flit == prev_rp_out_np))
      fail("rp_out_np dropped valid or changed its flit before ready");
    if (hold_rp_out_cpl && !(rp_out_cpl.valid && rp_out_cpl.flit == prev_rp_out_cpl))
      fail("rp_out_cpl dropped valid or changed its flit before ready");
    if (hold_fb_req && !(fb_req.valid && fb_req.flit == prev_fb_req))
      fail("fb_req dropped valid or changed its flit before ready");
    if (hold_fb_tgt_rsp && !(fb_tgt_rsp.valid && fb_tgt_rsp.flit == prev_fb_tgt_rsp))
      fail("fb_tgt_rsp dropped valid or changed its flit before ready");
    if (hold_fb_tgt_data && !(fb_tgt_data.valid && fb_tgt_data.flit == prev_fb_tgt_data))
      fail("fb_tgt_data dropped valid or changed its flit before ready");
  endtask

  task automatic record_holds();
    hold_rp_out_p = rp_out_p.valid && !rp_out_p.ready;
    hold_rp_out_np = rp_out_np.valid && !rp_out_np.ready;
    hold_rp_out_cpl = rp_out_cpl.valid && !rp_out_cpl.ready;
    hold_fb_req = fb_req.valid && !fb_req.ready;
    hold_fb_tgt_rsp = fb_tgt_rsp.valid && !fb_tgt_rsp.ready;
    hold_fb_tgt_data = fb_tgt_data.valid && !fb_tgt_data.ready;
    prev_rp_out_p = rp_out_p.flit;
    prev_rp_out_np = rp_out_np.flit;
    prev_rp_out_cpl = rp_out_cpl.flit;
    prev_fb_req = fb_req.flit;
    prev_fb_tgt_rsp = fb_tgt_rsp.flit;
    prev_fb_tgt_data = fb_tgt_data.flit;
  endtask

  task automatic check_stop_rules();
    bit allowed;
    bit drained;
    int p_head;

    // Ack rises only when drained and after the settle time
    drained = model_drained();
    if (stop_port.ack && !ack_d1 && stop_d1) begin
      if (!drained)
        fail($sformatf(
             "ack raised before drain (settle %0d of %0d cycles,%s)",
             since_reset,
             settle_time,
             open_reads()
             ));
      ack_rise_cycle = cycle;
      acks_seen++;
    end
    if (stop_port.ack && !stop_d1 && !stop_d2 && !stop_port.stop) fail("ack high with stop low");
    if (ack_d1 && stop_d1 && stop_port.stop && !stop_port.ack) fail("ack dropped while stop high");
    if (stop_port.stop && stop_d1 && drained && !stop_port.ack) drained_run++;
    else drained_run = 0;
    if (drained_run > int'(AckBound)) fail("ack missing although the port has drained");

    // New forwards while stopped
    allow_hist[2] = allow_hist[1];
    allow_hist[1] = allow_hist[0];
    allow_hist[0] = non_exec_read_open() && !stop_port.ack;
    push_hist[2]  = push_hist[1];
    push_hist[1]  = push_hist[0];
    push_hist[0]  = push_limit();
    if (stop_port.flush && debt_limit > push_hist[0]) push_hist[0] = debt_limit;
    if (fb_req.valid && !fb_req_pending && stop_d1 && stop_d2) begin
      if (fb_req.flit.op == OpReadShared) fail("non-posted request forwarded while stopped");
      p_head = p_pend.size() != 0 ? p_pend[0] : next_idx;
      allowed = allow_hist[0] || allow_hist[1] || allow_hist[2] || p_head < push_hist[0] ||
          p_head < push_hist[1] || p_head < push_hist[2];
      if (!allowed) fail($sformatf("posted write %0d forwarded while stopped", p_head));
    end

    // Flush completes only after the debt writes have
    if (flush_d1 && stop_port.flush && stop_port.flush_done && p_open_below(debt_limit + 1))
      fail("flush_done raised while a posted write ahead of the debt completion is open");
    if (stop_port.flush && stop_port.flush_done) flush_done_seen++;
    if (stop_port.flush && !stop_port.flush_done) flush_run++;
    else flush_run = 0;
    if (flush_run > int'(FlushBound)) fail("flush_done missing");

    // Executor completions are delivered at once
    foreach (rq_state[rq])
      if (rq_exec[rq] && rq_state[rq] == RqCompleted && cycle - rq_cpl_cycle[rq] > ExecBound)
        fail($sformatf("executor completion %0d not delivered", rq));
    if (dev_cpl_presenting && rq_exec[in_rq[dev_cpl_q[0]]] &&
        rq_state[in_rq[dev_cpl_q[0]]] != RqVoid && cycle - dev_cpl_since > ExecBound)
      fail("executor completion not accepted from the device");
  endtask

  // GENERATORS
  task automatic make_traffic();
    int rq;
    if (traffic_on) begin
      if (chance(p_rate) && window_ok()) device_post();
      if (chance(np_rate) && window_ok()) void'(device_read());
      if (tgt_q.size() < 4) begin
        if (chance(wr_rate)) begin
          if (chance(5)) tgt_other();
          else void'(tgt_request(1'b1, 1'b0, 1'b0));
        end else if (reads_on && (reads_during_stop || !stop_port.stop) && chance(
                rd_rate
            ) && reads_outstanding(
                1'b0, 1'b0
            ) < int'(MaxTgtReads))
          void'(tgt_request(1'b0, 1'b0, chance(zero_len_pct)));
      end
    end
    for (int i = 0; i < dev_sched.size(); i++) begin
      if (dev_sched[i].due <= cycle && window_ok() && (!cpl_hold || rq_state[dev_sched[i].rq] == RqVoid))
      begin
        device_complete(dev_sched[i].rq);
        dev_sched.delete(i);
        break;
      end
    end
  endtask

  // DRIVERS
  task automatic drive();
    bit present_cpl;
    rp_in_p.valid <= dev_p_q.size() != 0;
    if (dev_p_q.size() != 0) rp_in_p.flit <= in_tlp[dev_p_q[0]];
    rp_in_np.valid <= dev_np_q.size() != 0;
    if (dev_np_q.size() != 0) rp_in_np.flit <= in_tlp[dev_np_q[0]];
    present_cpl = dev_cpl_presenting;
    if (!present_cpl && dev_cpl_q.size() != 0) begin
      present_cpl   = !strict_order || dev_p_q.size() == 0 || dev_p_q[0] > dev_cpl_q[0];
      dev_cpl_since = cycle;
    end
    dev_cpl_presenting = present_cpl;
    rp_in_cpl.valid <= present_cpl;
    if (present_cpl) rp_in_cpl.flit <= in_tlp[dev_cpl_q[0]];

    if (!fab_rsp_cur_valid) begin
      foreach (fab_rsp_pend[i]) begin
        if (fab_rsp_pend[i].due <= cycle) begin
          fab_rsp_cur = fab_rsp_pend[i];
          fab_rsp_cur_valid = 1'b1;
          fab_rsp_pend.delete(i);
          break;
        end
      end
    end
    fb_rsp.valid <= fab_rsp_cur_valid;
    fb_rsp.flit <= '{
        dst: ShimNode,
        src: HomeNode,
        tag: fab_rsp_cur.tag,
        status: RspOk,
        result: '0
    };
    if (!fab_din_cur_valid) begin
      foreach (fab_din_pend[i]) begin
        if (fab_din_pend[i].due <= cycle) begin
          fab_din_cur = fab_din_pend[i];
          fab_din_cur_valid = 1'b1;
          fab_din_pend.delete(i);
          break;
        end
      end
    end
    fb_din.valid <= fab_din_cur_valid;
    fb_din.flit <= '{
        kind: DataRead,
        dst: ShimNode,
        src: HomeNode,
        tag: fab_din_cur.tag,
        data: fab_din_cur.data,
        byte_en: '1,
        poison: fab_din_cur.poison,
        debt: 1'b0
    };
    fb_tgt.valid <= tgt_q.size() != 0;
    if (tgt_q.size() != 0) fb_tgt.flit <= rq_flit[tgt_q[0]];

    rp_out_p.ready <= chance(sink_ready_pct);
    rp_out_np.ready <= !np_sink_blocked && chance(sink_ready_pct);
    rp_out_cpl.ready <= chance(sink_ready_pct);
    fb_req.ready <= chance(sink_ready_pct);
    fb_tgt_rsp.ready <= chance(sink_ready_pct);
    fb_tgt_data.ready <= chance(sink_ready_pct);
  endtask

  task automatic step();
    cycle++;
    if (cycle > WatchdogCycles) fail("cycle watchdog expired");

    if (!rst_n) begin
      if (!reset_prev) model_reset();
      else if (!power_on) check_reset_transfers();
      power_on = 1'b0;
      reset_prev = 1'b1;
      since_reset = 0;
      hold_rp_out_p = 0;
      hold_rp_out_np = 0;
      hold_rp_out_cpl = 0;
      hold_fb_req = 0;
      hold_fb_tgt_rsp = 0;
      hold_fb_tgt_data = 0;
      stop_d2 = stop_d1;
      stop_d1 = stop_port.stop;
      ack_d1 = 1'b0;
      flush_d1 = 1'b0;
      drive();
      return;
    end
    reset_prev = 1'b0;

    check_holds();
    check_stop_rules();

    // Deliveries are judged against the state before this edge
    if (fb_tgt_data.valid && fb_tgt_data.ready) take_fb_tgt_data();
    if (fb_req.valid && fb_req.ready) take_fb_req();
    if (fb_tgt_rsp.valid && fb_tgt_rsp.ready) take_fb_tgt_rsp();
    if (rp_out_p.valid && rp_out_p.ready) take_rp_out_p();
    if (rp_out_np.valid && rp_out_np.ready) take_rp_out_np();
    if (rp_out_cpl.valid && rp_out_cpl.ready) take_rp_out_cpl();
    fb_req_pending = fb_req.valid && !fb_req.ready;

    if (rp_in_p.valid && rp_in_p.ready) give_rp_in(KindP);
    if (rp_in_np.valid && rp_in_np.ready) give_rp_in(KindNp);
    if (rp_in_cpl.valid && rp_in_cpl.ready) give_rp_in(KindCpl);
    if (fb_rsp.valid && fb_rsp.ready) give_fb_rsp();
    if (fb_din.valid && fb_din.ready) give_fb_din();
    if (fb_tgt.valid && fb_tgt.ready) give_fb_tgt();

    record_holds();
    if (stop_d1 && !stop_port.stop) debt_limit = -1;

    // The executor has given up every read still at the port in an open cycle
    if (!stop_port.stop)
      foreach (rq_state[rq])
        if (rq_exec[rq] && !rq_write[rq] && rq_state[rq] inside {RqAccepted, RqSent})
          rq_expired[rq] = 1'b1;

    stop_d2  = stop_d1;
    stop_d1  = stop_port.stop;
    ack_d1   = stop_port.ack;
    flush_d1 = stop_port.flush;
    since_reset++;
    make_traffic();
    drive();
  endtask

  always @(posedge clk) step();

  // SCENARIO HELPERS
  task automatic cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_until_ack(int unsigned bound);
    int unsigned waited;
    waited = 0;
    while (!stop_port.ack) begin
      cycles(1);
      if (++waited > bound) fail("ack never raised");
    end
  endtask

  task automatic wait_flush_done();
    int unsigned waited;
    waited = 0;
    while (!stop_port.flush_done) begin
      cycles(1);
      if (++waited > FlushBound) fail("flush_done never raised");
    end
  endtask

  task automatic raise_stop();
    @(negedge clk);
    stop_port.stop = 1'b1;
  endtask

  task automatic resume();
    @(negedge clk);
    stop_port.stop  = 1'b0;
    stop_port.flush = 1'b0;
  endtask

  function automatic bit everything_done();
    if (dev_p_q.size() || dev_np_q.size() || dev_cpl_q.size() || dev_sched.size()) return 1'b0;
    if (fab_rsp_pend.size() || fab_din_pend.size() || fab_rsp_cur_valid || fab_din_cur_valid)
      return 1'b0;
    if (tgt_q.size() || open_idx.num() || dev_np_by_tag.num()) return 1'b0;
    foreach (rq_state[rq]) if (rq_state[rq] inside {RqAccepted, RqSent, RqCompleted}) return 1'b0;
    return 1'b1;
  endfunction

  task automatic quiesce();
    int unsigned waited;
    traffic_on = 1'b0;
    cpl_hold   = 1'b0;
    resume();
    waited = 0;
    while (!everything_done()) begin
      cycles(1);
      if (++waited > DrainBound)
        fail($sformatf(
             "traffic did not drain: device P %0d NP %0d CPL %0d, open link indices %0d, held %0d",
             dev_p_q.size(),
             dev_np_q.size(),
             dev_cpl_q.size(),
             open_idx.num(),
             held_posts()
             ));
    end
    cycles(20);
  endtask

  task automatic reset_shim(int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    stop_port.stop = 1'b1;
    stop_port.flush = 1'b0;
    traffic_on = 1'b0;
    cycles(length);

    // First-cycle accesses on every inbound channel
    if (dev_p_q.size() == 0 && window_ok()) device_post();
    if (dev_np_q.size() == 0 && window_ok()) void'(device_read());
    if (tgt_q.size() == 0) void'(tgt_request(1'b1, 1'b0, 1'b0));
    cycles(1);
    rst_n = 1'b1;
  endtask

  task automatic restart(int unsigned length);
    int unsigned waited;
    reset_shim(length);
    waited = 0;
    while (stale_dev_cpls != 0 || fab_tag_stale.num() != 0) begin
      cycles(1);
      if (++waited > 400) fail("pre-reset completions were not accepted after reset");
    end
    wait_until_ack(settle_time + AckBound + 400);
    reads_on = 1'b1;
    resume();
  endtask

  // The executor's MMIO access during the hold, with a flush when it left debt
  task automatic exec_access();
    int write_rq;
    int read_rq;
    int debt_before;
    int saved_rate;
    saved_rate = p_rate;
    p_rate = 0;
    debt_before = debt_deliveries;
    do write_rq = tgt_request(1'b1, 1'b1, 1'b0); while (write_rq < 0);
    do read_rq = tgt_request(1'b0, 1'b1, chance(50)); while (read_rq < 0);
    wait_rq(read_rq, RqDone, DrainBound);
    wait_rq(write_rq, RqDone, DrainBound);
    if (debt_deliveries != debt_before) begin
      @(negedge clk);
      stop_port.flush = 1'b1;
      wait_flush_done();
      cycles(urange(1, 10));
    end
    p_rate = saved_rate;
  endtask

  task automatic stop_epoch(int unsigned hold_cycles);
    raise_stop();
    wait_until_ack(DrainBound);
    cycles(hold_cycles);
    if (chance(50) && held_posts() <= 16) exec_access();
    resume();
  endtask

  task automatic random_traffic(int unsigned length, int unsigned epoch_every);
    int unsigned done;
    done = 0;
    traffic_on = 1'b1;
    while (done < length) begin
      cycles(urange(epoch_every / 2, epoch_every));
      stop_epoch(urange(0, 40));
      done += epoch_every;
    end
  endtask

  task automatic wait_state(int idx, state_e state, int unsigned bound);
    int unsigned waited;
    waited = 0;
    while (in_state[idx] != state) begin
      cycles(1);
      if (++waited > bound) fail($sformatf("link index %0d never reached state %0d", idx, state));
    end
  endtask

  task automatic wait_rq(int rq, rq_state_e state, int unsigned bound);
    int unsigned waited;
    waited = 0;
    while (rq_state[rq] != state) begin
      cycles(1);
      if (++waited > bound) fail($sformatf("MMIO request %0d never reached state %0d", rq, state));
    end
  endtask

  // DIRECTED SCENARIOS
  task automatic scenario_drain_hold();
    int held_first;
    fab_lat_min = 20;
    fab_lat_max = 40;
    for (int i = 0; i < 6; i++) begin
      device_post();
      if (i % 2 == 0) void'(device_read());
    end
    cycles(8);
    raise_stop();
    for (int i = 0; i < 3; i++) begin
      device_post();
      void'(device_read());
    end
    wait_until_ack(DrainBound);
    held_first = held_posts();
    if (held_first < 3) fail($sformatf("only %0d posted writes held at ack", held_first));
    if (np_pend.size() < 3) fail("non-posted requests were not held");
    cycles(60);
    if (held_posts() != held_first) fail("held posted writes moved during the hold");
    resume();
    fab_lat_min = 1;
    fab_lat_max = 20;
  endtask

  task automatic scenario_drain_push();
    int rq;
    int posts[3];
    fab_lat_min = 30;
    fab_lat_max = 40;
    cpl_hold = 1'b1;
    do rq = tgt_request(1'b0, 1'b0, 1'b0); while (rq < 0);
    wait_rq(rq, RqSent, 400);
    raise_stop();
    cycles(4);
    foreach (posts[i]) begin
      posts[i] = next_idx;
      device_post();
    end
    cycles(2);
    cpl_hold = 1'b0;
    wait_rq(rq, RqDone, DrainBound);
    foreach (posts[i])
      if (in_state[posts[i]] != StCompleted) fail("completion delivered ahead of a pushed write");
    wait_until_ack(DrainBound);
    cycles(20);
    resume();
    fab_lat_min = 1;
    fab_lat_max = 20;
    wait_quiet();

    // A completion ordered behind more posted writes than the hold buffer
    // takes can only arrive if the writes keep flowing while its read is out
    flood_behind_read();
    wait_quiet();

    // A read that reaches the port after its ack releases no posted write, and
    // only its completion pushes the older ones
    push_after_ack();
  endtask

  task automatic wait_quiet();
    int unsigned waited;
    waited = 0;
    while (!everything_done()) begin
      cycles(1);
      if (++waited > DrainBound) fail("traffic never settled between rounds");
    end
  endtask

  task automatic flood_behind_read();
    int rq;
    int posts[$];
    strict_order = 1'b1;
    cpl_hold = 1'b1;
    do rq = tgt_request(1'b0, 1'b0, 1'b0); while (rq < 0);
    wait_rq(rq, RqSent, 400);
    raise_stop();
    cycles(4);
    for (int i = 0; i < 24; i++) begin
      posts.push_back(next_idx);
      device_post();
    end
    cycles(2);
    cpl_hold = 1'b0;
    wait_rq(rq, RqDone, DrainBound);
    foreach (posts[i])
      if (in_state[posts[i]] != StCompleted) fail("completion delivered ahead of an older write");
    wait_until_ack(DrainBound);
    cycles(20);
    resume();
    strict_order = 1'b0;
  endtask

  task automatic push_after_ack();
    int rq;
    int held;
    int posts[$];
    raise_stop();
    for (int i = 0; i < 4; i++) begin
      posts.push_back(next_idx);
      device_post();
    end
    wait_until_ack(DrainBound);
    cycles(8);
    held = held_posts();
    if (held != posts.size())
      fail($sformatf("%0d of %0d posted writes held at ack", held, posts.size()));
    cpl_hold = 1'b1;
    do rq = tgt_request(1'b0, 1'b0, 1'b0); while (rq < 0);
    wait_rq(rq, RqSent, 400);
    cycles(60);
    if (held_posts() != held) fail("posted writes released by a read that arrived after the ack");
    cpl_hold = 1'b0;
    wait_rq(rq, RqDone, DrainBound);
    foreach (posts[i])
      if (in_state[posts[i]] != StCompleted) fail("completion after the ack passed an older write");
    cycles(20);
    resume();
  endtask

  // A device has at most 16 posted writes ahead of a locked MMIO completion
  task automatic hold_round(bit with_debt);
    int write_rq;
    int read_rq;
    int posts[];
    posts = new[urange(1, 16)];
    raise_stop();
    wait_until_ack(DrainBound);
    cpl_hold = 1'b1;
    if (with_debt) begin
      foreach (posts[i]) begin
        posts[i] = next_idx;
        device_post();
      end
      cycles(20);
    end
    do write_rq = tgt_request(1'b1, 1'b1, 1'b0); while (write_rq < 0);
    do read_rq = tgt_request(1'b0, 1'b1, 1'b1); while (read_rq < 0);
    wait_rq(write_rq, RqDone, 400);
    wait_rq(read_rq, RqSent, 400);
    cpl_hold = 1'b0;
    if (!with_debt) begin
      wait_rq(read_rq, RqCompleted, 400);
      foreach (posts[i]) begin
        posts[i] = next_idx;
        device_post();
      end
    end
    wait_rq(read_rq, RqDone, ExecBound + 400);
    cycles(30);
    foreach (posts[i])
      if (!(in_state[posts[i]] inside {StDevice, StAccepted}))
        fail("posted write forwarded during the hold before the flush");
    @(negedge clk);
    stop_port.flush = 1'b1;
    wait_flush_done();
    if (with_debt)
      foreach (posts[i]) if (in_state[posts[i]] != StCompleted) fail("flush left a write");
    cycles(5);
    resume();
  endtask

  // An executor read that expired in one epoch completes after its Resume,
  // while the port is open or in the next stop behind held writes. With
  // held_in_queue the device takes the read only in the next stop.
  task automatic late_exec_round(bit in_next_stop, bit held_in_queue);
    int late_rq;
    int read_rq;
    int posts[];
    int debt_before;
    int drops_before;
    raise_stop();
    wait_until_ack(DrainBound);
    cpl_hold = 1'b1;
    np_sink_blocked = held_in_queue;
    do late_rq = tgt_request(1'b0, 1'b1, chance(50)); while (late_rq < 0);
    wait_rq(late_rq, held_in_queue ? RqAccepted : RqSent, 400);
    cycles(urange(1, 20));
    resume();
    drops_before = late_exec_drops;
    if (!in_next_stop) begin
      np_sink_blocked = 1'b0;
      cpl_hold = 1'b0;
      wait_rq(late_rq, RqDone, 400);
      cycles(urange(1, 4));
    end
    raise_stop();
    wait_until_ack(DrainBound);
    np_sink_blocked = 1'b0;
    wait_rq(late_rq, in_next_stop ? RqSent : RqDone, 400);
    posts = new[urange(1, 8)];
    foreach (posts[i]) begin
      posts[i] = next_idx;
      device_post();
    end
    cycles(20);
    debt_before = debt_deliveries;
    cpl_hold = 1'b0;
    wait_rq(late_rq, RqDone, 400);
    if (late_exec_drops != drops_before + 1) fail("late executor completion was not dropped");
    cycles(20);
    if (stop_port.debt) fail("late executor completion left an order debt");

    // The epoch's own read behind the same writes still passes with debt
    do read_rq = tgt_request(1'b0, 1'b1, chance(50)); while (read_rq < 0);
    wait_rq(read_rq, RqDone, ExecBound + 400);
    if (debt_deliveries != debt_before + 1)
      fail("executor completion after a late one lost its debt");
    foreach (posts[i])
      if (!(in_state[posts[i]] inside {StDevice, StAccepted}))
        fail("posted write forwarded during the hold before the flush");
    @(negedge clk);
    stop_port.flush = 1'b1;
    wait_flush_done();
    foreach (posts[i]) if (in_state[posts[i]] != StCompleted) fail("flush left a write");
    cycles(5);
    resume();
  endtask

  task automatic scenario_hold_debt();
    int debt_before;
    int clean_before;
    debt_before  = debt_deliveries;
    clean_before = clean_exec_deliveries;
    hold_round(1'b1);
    if (debt_deliveries != debt_before + 1) fail("executor completion did not carry debt");
    hold_round(1'b0);
    if (clean_exec_deliveries != clean_before + 1) fail("clean executor completion not seen");
    late_exec_round(1'b1, 1'b0);
    late_exec_round(1'b0, 1'b0);
    late_exec_round(1'b1, 1'b1);
  endtask

  task automatic scenario_link_order();
    int rq;
    int posts[24];
    strict_order = 1'b1;
    fab_lat_min = 5;
    fab_lat_max = 30;
    cpl_hold = 1'b1;
    do rq = tgt_request(1'b0, 1'b0, 1'b0); while (rq < 0);
    wait_rq(rq, RqSent, 400);
    raise_stop();
    cycles(3);
    foreach (posts[i]) begin
      posts[i] = next_idx;
      device_post();
    end
    cpl_hold = 1'b0;
    wait_until_ack(DrainBound);
    if (rq_state[rq] != RqDone) fail("ack before the core's MMIO read completed");
    foreach (posts[i]) if (in_state[posts[i]] != StCompleted) fail("write behind the drain left");
    resume();
    strict_order = 1'b0;
    fab_lat_min  = 1;
    fab_lat_max  = 20;
  endtask

  task automatic scenario_mmio();
    int rq;
    p_rate = 5;
    np_rate = 3;
    rd_rate = 30;
    wr_rate = 30;
    zero_len_pct = 40;
    traffic_on = 1'b1;
    random_traffic(6000, 300);
    traffic_on = 1'b0;
    do rq = tgt_request(1'b1, 1'b0, 1'b0); while (rq < 0);
    do rq = tgt_request(1'b0, 1'b0, 1'b1); while (rq < 0);
    wait_rq(rq, RqDone, 800);
  endtask

  // A port that has sent nothing since its reset is presented, while stopped,
  // stamp 65,535 on one class and stamp 0 on the other in one cycle, then
  // posted writes 1 to 7. At Resume the writes enter the fabric in stamp order,
  // and the read follows every older write.
  task automatic scenario_stamp_wrap(bit read_first);
    int read_idx;
    int posts[$];
    int order[$];
    quiesce();

    // Reset with nothing presented, then stopped until the ack
    @(negedge clk);
    rst_n = 1'b0;
    stop_port.stop = 1'b1;
    stop_port.flush = 1'b0;
    cycles(4);
    rst_n = 1'b1;
    wait_until_ack(settle_time + AckBound);
    fb_order.delete();

    // Stamps 65,535 and 0 together, then writes 1 to 7
    next_idx += int'(StampTop) - next_idx % (int'(StampTop) + 1);
    $display("cycle %0d: stamp 65,535 on the %0s channel", cycle, read_first ? "read" : "write");
    if (read_first) begin
      read_idx = next_idx;
      if (!device_read()) fail("no device tag for the read");
      posts.push_back(next_idx);
      device_post();
    end else begin
      posts.push_back(next_idx);
      device_post();
      read_idx = next_idx;
      if (!device_read()) fail("no device tag for the read");
    end
    for (int i = 0; i < 7; i++) begin
      posts.push_back(next_idx);
      device_post();
    end
    if (in_tlp[posts[0]].stamp != (read_first ? stamp_t'(0) : stamp_t'(StampTop)) ||
        in_tlp[read_idx].stamp != (read_first ? stamp_t'(StampTop) : stamp_t'(0)))
      fail("the first two stamps are not 65,535 and 0");
    cycles(40);
    if (fb_order.size() != 0) fail("a transfer entered the fabric while the port was stopped");

    // Release, and the order in which they entered the fabric
    resume();
    wait_quiet();
    order = fb_order;
    if (order.size() != posts.size() + 1)
      fail($sformatf(
           "%0d transfers entered the fabric, expected %0d", order.size(), posts.size() + 1));
    // Writes keep stamp order and may pass the read, which never passes an
    // older write.
    begin
      int write_rank = 0;
      int read_rank = -1;
      foreach (order[i]) begin
        if (order[i] == read_idx) begin
          read_rank = i;
        end else if (write_rank < posts.size() && order[i] == posts[write_rank]) begin
          write_rank++;
        end else begin
          fail($sformatf("stamp %0d entered the fabric out of stamp order", in_tlp[order[i]].stamp
               ));
        end
      end
      if (read_rank < 0) fail("the read never entered the fabric");
      else if (!read_first && read_rank == 0)
        fail("the read with stamp 0 entered the fabric before the older write with stamp 65,535");
    end
  endtask

  // MAIN
  initial begin
    int unsigned length;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    stop_port.stop = 1'b1;
    stop_port.flush = 1'b0;
    settle_time = timer_t'(urange(30, 60));
    if (test_name == "reset_settle") settle_time = 20'd300;
    else if (chance(10)) settle_time = TimerCfgDefault.settle_time;
    rp_in_p.valid = 1'b0;
    rp_in_np.valid = 1'b0;
    rp_in_cpl.valid = 1'b0;
    fb_rsp.valid = 1'b0;
    fb_din.valid = 1'b0;
    fb_tgt.valid = 1'b0;

    // Power-on reset and first-cycle accesses
    cycles(4);
    device_post();
    void'(device_read());
    void'(tgt_request(1'b1, 1'b0, 1'b0));
    cycles(1);
    rst_n = 1'b1;
    wait_until_ack(settle_time + AckBound);
    if (since_reset < settle_time) fail("ack before settle time");
    resume();

    // Traffic, then a reset in its middle
    if (test_name == "reset_settle") begin
      fab_lat_min = 20;
      fab_lat_max = 60;
      dev_lat_min = 20;
      dev_lat_max = 60;
    end
    traffic_on = 1'b1;
    length = urange(300, 900);
    random_traffic(length, 250);
    traffic_on = 1'b1;
    cycles(urange(20, 80));
    restart(urange(2, 5));
    fab_lat_min = 1;
    fab_lat_max = 20;
    dev_lat_min = 1;
    dev_lat_max = 20;

    case (test_name)
      "order": begin
        sink_ready_pct = 70;
        random_traffic(12000, 400);
      end
      "drain_hold": begin
        traffic_on = 1'b0;
        repeat (3) scenario_drain_hold();
      end
      "drain_push": begin
        traffic_on = 1'b0;
        repeat (3) scenario_drain_push();
      end
      "hold_debt": begin
        traffic_on = 1'b0;
        repeat (2) scenario_hold_debt();
      end
      "link_order": begin
        traffic_on = 1'b0;
        scenario_link_order();
      end
      "mmio":  scenario_mmio();
      "stamp_wrap": begin
        traffic_on = 1'b0;
        scenario_stamp_wrap(1'b1);
        scenario_stamp_wrap(1'b0);
      end
      "reset_settle": begin
        random_traffic(1000, 300);
        restart(3);
        random_traffic(600, 300);
      end
      default: fail({"unknown test ", test_name});
    endcase

    quiesce();
    if (acks_seen == 0) fail("no ack was seen");
    $display("RESULT PASS: %0d cycles, %0d link indices, %0d MMIO requests", cycle, next_idx,
             rq_next);
    $finish;
  end

endmodule
