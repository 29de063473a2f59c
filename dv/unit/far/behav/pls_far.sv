// Behavioural far-atomics engine with plantable faults, for checking the unit testbench.
module pls_far
  import pls_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input node_t         node,
          pls_chan_if.rx far_req,
          pls_chan_if.tx far_rsp,
          pls_chan_if.tx far_rd,
          pls_chan_if.rx far_rdata,
          pls_chan_if.tx far_wb,
    input logic          line_wanted_valid,
    input line_addr_t    line_wanted
);

  typedef enum int {
    ChainFree,
    ChainReading,
    ChainReady,
    ChainWriting
  } chain_state_e;

  typedef struct {
    chain_state_e state;
    line_addr_t   line;
    line_t        data;
    logic         poison;
    bit           closed;
    longint       next_exec;
    fab_req_t     atoms[$];
  } chain_t;

  chain_t chains[FarTrackers];
  int open_chain[line_addr_t];
  int unsigned waiting = 0;
  fab_rsp_t rsp_q[$];
  far_rd_t rd_q[$];
  far_wb_t wb_q[$];
  line_addr_t lingering[$];  // planted fault: tags closed one cycle late
  longint cycle = 0;
  longint accepts = 0;
  logic req_ready_q = 1'b0;

  assign far_req.ready   = rst_n && req_ready_q;
  assign far_rdata.ready = rst_n;

  // FAULTS
  bit plant_carry;
  bit plant_join_closed;
  bit plant_no_poison;
  bit plant_cas_write;
  bit plant_smin_unsigned;
  bit plant_bubble;
  bit plant_slow_chain;
  bit plant_ignore_wanted;
  bit plant_error_reads;
  bit plant_cas16;
  bit plant_src;

  initial begin
    plant_carry = $test$plusargs("plant_carry");
    plant_join_closed = $test$plusargs("plant_join_closed");
    plant_no_poison = $test$plusargs("plant_no_poison");
    plant_cas_write = $test$plusargs("plant_cas_write");
    plant_smin_unsigned = $test$plusargs("plant_smin_unsigned");
    plant_bubble = $test$plusargs("plant_bubble");
    plant_slow_chain = $test$plusargs("plant_slow_chain");
    plant_ignore_wanted = $test$plusargs("plant_ignore_wanted");
    plant_error_reads = $test$plusargs("plant_error_reads");
    plant_cas16 = $test$plusargs("plant_cas16");
    plant_src = $test$plusargs("plant_src");
  end

  function automatic rsp_status_e classify(fab_req_t req);
    if (req.op != OpAtomic || req.amo > AmoCas || req.size > Size16) return RspError;
    if ((req.addr[3:0] & ((4'd1 << req.size) - 4'd1)) != 4'd0) return RspError;
    if (req.size == Size16 && req.amo != AmoCas) return RspUnsupported;
    return RspOk;
  endfunction

  function automatic operand_t mask_of(amo_size_e size);
    operand_t mask;
    mask = '0;
    for (int i = 0; i < (8 << size); i++) mask[i] = 1'b1;
    return mask;
  endfunction

  function automatic void execute(int c);
    fab_req_t req;
    fab_rsp_t rsp;
    operand_t mask;
    operand_t old_value;
    operand_t a;
    operand_t b;
    operand_t value;
    int unsigned offset;
    int unsigned bits;
    bit write;
    req = chains[c].atoms.pop_front();
    waiting--;
    rsp = '0;
    rsp.dst = req.src;
    rsp.src = plant_src ? node_of(node.socket, AgentHomeBase) : node;
    rsp.tag = req.tag;
    if (chains[c].poison && !plant_no_poison) begin
      rsp.status = RspFaultPoison;
      rsp_q.push_back(rsp);
      return;
    end
    offset = req.addr[5:0];
    bits = 8 << req.size;
    mask = mask_of(req.size);
    old_value = '0;
    for (int i = 0; i < bits; i++) old_value[i] = chains[c].data[offset*8+i];
    a = old_value;
    b = req.operand & mask;
    write = 1'b1;
    case (req.amo)
      AmoAdd: begin
        value = (a + b) & mask;
        if (plant_carry && req.size == Size8) value[63:32] = a[63:32] + b[63:32];
      end
      AmoAnd:  value = a & b;
      AmoOr:   value = a | b;
      AmoXor:  value = a ^ b;
      AmoSmin, AmoSmax: begin
        bit less;
        if (a[bits-1] != b[bits-1] && !plant_smin_unsigned) less = b[bits-1];
        else less = b < a;
        value = ((req.amo == AmoSmin) == less) ? b : a;
      end
      AmoUmin: value = (b < a) ? b : a;
      AmoUmax: value = (a < b) ? b : a;
      AmoSwap: value = b;
      default: begin
        operand_t compare;
        compare = req.compare & mask;
        if (plant_cas16 && req.size == Size16) write = a[63:0] == compare[63:0];
        else write = a == compare;
        if (plant_cas_write) write = 1'b1;
        value = write ? b : a;
      end
    endcase
    if (write) for (int i = 0; i < bits; i++) chains[c].data[offset*8+i] = value[i];
    rsp.status = RspOk;
    rsp.result = old_value;
    rsp_q.push_back(rsp);
  endfunction

  function automatic void close(int c);
    far_wb_t wb;
    if (open_chain.exists(chains[c].line) && open_chain[chains[c].line] == c) begin
      if (plant_join_closed) lingering.push_back(chains[c].line);
      else open_chain.delete(chains[c].line);
    end
    wb.line   = chains[c].line;
    wb.data   = chains[c].data;
    wb.poison = chains[c].poison;
    wb_q.push_back(wb);
    chains[c].state = ChainWriting;
  endfunction

  function automatic int free_chain();
    for (int c = 0; c < FarTrackers; c++) if (chains[c].state == ChainFree) return c;
    return -1;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      for (int c = 0; c < FarTrackers; c++) begin
        chains[c].state = ChainFree;
        chains[c].atoms.delete();
      end
      open_chain.delete();
      rsp_q.delete();
      rd_q.delete();
      wb_q.delete();
      lingering.delete();
      waiting = 0;
    end else begin
      // handshakes of the edge
      if (far_rsp.valid && far_rsp.ready) void'(rsp_q.pop_front());
      if (far_rd.valid && far_rd.ready) void'(rd_q.pop_front());
      if (far_wb.valid && far_wb.ready) begin
        for (int c = 0; c < FarTrackers; c++)
        if (chains[c].state == ChainWriting && chains[c].line == wb_q[0].line) begin
          chains[c].state = ChainFree;
          break;
        end
        void'(wb_q.pop_front());
      end
      if (far_rdata.valid && far_rdata.ready) begin
        int c;
        c = int'(far_rdata.flit.id);
        chains[c].data = far_rdata.flit.data;
        chains[c].poison = far_rdata.flit.poison;
        chains[c].state = ChainReady;
        chains[c].next_exec = cycle;
      end
      if (line_wanted_valid && !plant_ignore_wanted && open_chain.exists(line_wanted)) begin
        chains[open_chain[line_wanted]].closed = 1'b1;
        open_chain.delete(line_wanted);
      end

      // acceptance
      if (far_req.valid && far_req.ready) begin
        fab_req_t   req;
        line_addr_t line;
        req  = far_req.flit;
        line = req.addr[PaW-1:LineOffsetW];
        accepts++;
        if (classify(req) != RspOk) begin
          fab_rsp_t rsp;
          rsp = '0;
          rsp.dst = req.src;
          rsp.src = node;
          rsp.tag = req.tag;
          rsp.status = classify(req);
          rsp_q.push_back(rsp);
          if (plant_error_reads) begin
            far_rd_t rd;
            int c;
            c = free_chain();
            if (c >= 0 && !open_chain.exists(line)) begin
              chains[c].state = ChainReading;
              chains[c].line = line;
              chains[c].closed = 1'b0;
              open_chain[line] = c;
              rd.line = line;
              rd.id = far_id_t'(c);
              rd_q.push_back(rd);
            end
          end
        end else if (open_chain.exists(line)) begin
          chains[open_chain[line]].atoms.push_back(req);
          waiting++;
        end else begin
          int c;
          far_rd_t rd;
          c = free_chain();
          chains[c].state = ChainReading;
          chains[c].line = line;
          chains[c].closed = 1'b0;
          chains[c].atoms.push_back(req);
          waiting++;
          open_chain[line] = c;
          rd.line = line;
          rd.id = far_id_t'(c);
          rd_q.push_back(rd);
        end
      end

      while (lingering.size() != 0) open_chain.delete(lingering.pop_front());

      // execution, one atomic per chain every 2 cycles
      for (int c = 0; c < FarTrackers; c++)
      if (chains[c].state == ChainReady && cycle >= chains[c].next_exec) begin
        if (chains[c].atoms.size() != 0) begin
          execute(c);
          chains[c].next_exec = cycle + (plant_slow_chain ? 3 : 2);
        end
        if (chains[c].atoms.size() == 0) close(c);
      end
    end

    far_rsp.valid <= rst_n && rsp_q.size() != 0;
    far_rsp.flit <= rsp_q.size() != 0 ? rsp_q[0] : '0;
    far_rd.valid <= rst_n && rd_q.size() != 0;
    far_rd.flit <= rd_q.size() != 0 ? rd_q[0] : '0;
    far_wb.valid <= rst_n && wb_q.size() != 0;
    far_wb.flit <= wb_q.size() != 0 ? wb_q[0] : '0;
    req_ready_q <= rst_n && waiting + rsp_q.size() < FarTrackers - 2 && free_chain() >= 0 &&
        !(plant_bubble && accepts % 100 == 99);
  end
endmodule
