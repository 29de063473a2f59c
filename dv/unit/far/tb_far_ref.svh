// What the far-atomics engine of one home slice must answer, and what its lines
// must hold, in the order in which it accepts atomics.
typedef struct {
  rsp_status_e status;
  operand_t    result;
  fab_req_t    req;
  line_addr_t  line;
  bit          ordered;   // took a place in the order of its line
  longint      accepted;  // cycle of the transfer on the request channel
} tb_far_expect_t;

class tb_far_ref;
  string name;
  node_t engine;
  bit far_enable = 1'b1;

  // LINE STATE
  line_t image[line_addr_t];  // every ordered atomic applied
  bit poisoned[line_addr_t];
  line_t history[line_addr_t][$];  // values since the last matched write-back
  int unsigned ordered_count[line_addr_t];

  // OPEN ATOMICS
  tb_far_expect_t open[int];

  // RESULTS
  int unsigned errors = 0;
  string first_error = "";
  int unsigned accepted = 0;
  int unsigned answered = 0;
  int unsigned answered_by_home = 0;
  int unsigned status_count[rsp_status_e];
  int unsigned cas_hits = 0;
  int unsigned cas_misses = 0;
  int unsigned write_backs = 0;

  function new(string name, node_t engine);
    this.name   = name;
    this.engine = engine;
  endfunction

  // HOOKS
  virtual function void error(string message);
    errors++;
    if (first_error == "") first_error = message;
    if (errors <= 20) $display("ERROR: %s: %s", name, message);
  endfunction

  virtual function line_t initial_line(line_addr_t line);
    line_t result;
    logic [63:0] word;
    word = {line[31:0], ~line[31:0]} ^ 64'h2545_f491_4f6c_dd1d;
    for (int i = 0; i < LineBytes / 8; i++) begin
      result[i*64+:64] = word;
      word = {word[62:0], word[63] ^ word[62] ^ word[60] ^ word[59]} + 64'd3;
    end
    return result;
  endfunction

  // Called whenever the reference value of a line changes
  virtual function void line_changed(line_addr_t line, line_t value, bit poison);
  endfunction

  // ARITHMETIC
  static function operand_t size_mask(int unsigned bytes);
    operand_t mask;
    mask = '0;
    for (int i = 0; i < OperandW; i++) if (i < bytes * 8) mask[i] = 1'b1;
    return mask;
  endfunction

  static function bit signed_less(operand_t a, operand_t b, int unsigned bytes);
    bit sign_a;
    bit sign_b;
    sign_a = a[bytes*8-1];
    sign_b = b[bytes*8-1];
    if (sign_a != sign_b) return sign_a;
    return a < b;
  endfunction

  // Status of a request before any memory is looked at
  function rsp_status_e classify(fab_req_t req);
    int unsigned bytes;
    if (!far_enable) return RspUnsupported;
    if (req.op != OpAtomic) return RspError;
    if (int'(req.amo) > int'(AmoCas)) return RspError;
    if (int'(req.size) > int'(Size16)) return RspError;
    bytes = 1 << int'(req.size);
    if ((int'(req.addr[3:0]) % bytes) != 0) return RspError;
    if (req.size == Size16 && req.amo != AmoCas) return RspUnsupported;
    return RspOk;
  endfunction

  function operand_t extract(line_t value, paddr_t addr, int unsigned bytes);
    operand_t result;
    int unsigned offset;
    result = '0;
    offset = int'(addr[LineOffsetW-1:0]);
    for (int i = 0; i < bytes; i++) result[i*8+:8] = value[(offset+i)*8+:8];
    return result;
  endfunction

  function line_t insert(line_t value, paddr_t addr, int unsigned bytes, operand_t data);
    line_t result;
    int unsigned offset;
    result = value;
    offset = int'(addr[LineOffsetW-1:0]);
    for (int i = 0; i < bytes; i++) result[(offset+i)*8+:8] = data[i*8+:8];
    return result;
  endfunction

  // New value of the operand bytes and whether they are written
  function operand_t apply(fab_req_t req, operand_t old_value, output bit write);
    int unsigned bytes;
    operand_t mask;
    operand_t a;
    operand_t b;
    operand_t c;
    bytes = 1 << int'(req.size);
    mask = size_mask(bytes);
    a = old_value & mask;
    b = req.operand & mask;
    c = req.compare & mask;
    write = 1'b1;
    case (req.amo)
      AmoAdd:  return (a + b) & mask;
      AmoAnd:  return a & b;
      AmoOr:   return a | b;
      AmoXor:  return a ^ b;
      AmoSmin: return signed_less(b, a, bytes) ? b : a;
      AmoSmax: return signed_less(a, b, bytes) ? b : a;
      AmoUmin: return (b < a) ? b : a;
      AmoUmax: return (a < b) ? b : a;
      AmoSwap: return b;
      AmoCas: begin
        write = (a == c);
        return write ? b : a;
      end
      default: begin
        write = 1'b0;
        return a;
      end
    endcase
  endfunction

  // LINES
  function void touch(line_addr_t line);
    if (!image.exists(line)) begin
      image[line] = initial_line(line);
      poisoned[line] = 1'b0;
      history[line] = '{image[line]};
      ordered_count[line] = 0;
    end
  endfunction

  function line_t value_of(line_addr_t line);
    touch(line);
    return image[line];
  endfunction

  // The home changed a line that no chain holds
  function void home_write(line_addr_t line, line_t data, bit poison);
    touch(line);
    image[line] = data;
    poisoned[line] = poison;
    history[line] = '{data};
    line_changed(line, data, poison);
  endfunction

  static function int key_of(node_t src, tag_t tag);
    return int'({src, tag});
  endfunction

  // ACCEPTANCE
  function tb_far_expect_t accept(fab_req_t req, longint cycle);
    tb_far_expect_t item;
    int key;
    int unsigned bytes;
    key = key_of(req.src, req.tag);
    if (open.exists(key))
      error($sformatf(
            "atomic of %0d.%0d tag %0d accepted while one with that tag is open",
            req.src.socket,
            req.src.agent,
            req.tag
            ));
    accepted++;
    item.req = req;
    item.line = req.addr[PaW-1:LineOffsetW];
    item.accepted = cycle;
    item.result = '0;
    item.ordered = 1'b0;
    item.status = classify(req);
    if (item.status == RspOk) begin
      touch(item.line);
      item.ordered = 1'b1;
      ordered_count[item.line]++;
      if (poisoned[item.line]) begin
        item.status = RspFaultPoison;
      end else begin
        operand_t old_value;
        operand_t new_value;
        bit write;
        bytes = 1 << int'(req.size);
        old_value = extract(image[item.line], req.addr, bytes);
        new_value = apply(req, old_value, write);
        item.result = old_value;
        if (req.amo == AmoCas) begin
          if (write) cas_hits++;
          else cas_misses++;
        end
        if (write) begin
          image[item.line] = insert(image[item.line], req.addr, bytes, new_value);
          history[item.line].push_back(image[item.line]);
          line_changed(item.line, image[item.line], 1'b0);
        end
      end
    end
    open[key] = item;
    return item;
  endfunction

  // RESPONSES
  function void response(fab_rsp_t rsp);
    int key;
    tb_far_expect_t item;
    key = key_of(rsp.dst, rsp.tag);
    if (!open.exists(key)) begin
      error(
          $sformatf(
          "response to %0d.%0d tag %0d with no atomic open", rsp.dst.socket, rsp.dst.agent, rsp.tag
          ));
      return;
    end
    item = open[key];
    open.delete(key);
    answered++;
    if (status_count.exists(rsp.status)) status_count[rsp.status]++;
    else status_count[rsp.status] = 1;
    if (rsp.src != engine)
      error($sformatf(
            "response to %0d.%0d tag %0d names source %0d.%0d, not the engine",
            rsp.dst.socket,
            rsp.dst.agent,
            rsp.tag,
            rsp.src.socket,
            rsp.src.agent
            ));
    if (rsp.status != item.status || rsp.result != item.result)
      error($sformatf(
            "%s %s size %0d at %h from %0d.%0d tag %0d: got %s %h, expected %s %h",
            item.req.op.name(),
            item.req.amo.name(),
            1 << int'(item.req.size),
            item.req.addr,
            rsp.dst.socket,
            rsp.dst.agent,
            rsp.tag,
            rsp.status.name(),
            rsp.result,
            item.status.name(),
            item.result
            ));
  endfunction

  // WRITE-BACKS
  // The data must be the line after some prefix of the atomics accepted since the
  // last write-back, because the engine decides where a chain closes.
  function void write_back(far_wb_t wb);
    int match;
    touch(wb.line);
    write_backs++;
    if (ordered_count[wb.line] == 0)
      error($sformatf("write-back of line %h, which no atomic named", wb.line));
    if (wb.poison != poisoned[wb.line]) begin
      error($sformatf(
            "write-back of line %h with poison %0d, expected %0d",
            wb.line,
            wb.poison,
            poisoned[wb.line]
            ));
      return;
    end
    match = -1;
    foreach (history[wb.line][i])
    if (history[wb.line][i] == wb.data) begin
      match = i;
      break;
    end
    if (match < 0) begin
      error($sformatf(
            "write-back of line %h holds %h, which no order of its atomics gives", wb.line, wb.data
            ));
      return;
    end
    repeat (match) void'(history[wb.line].pop_front());
  endfunction

  // RESET OF THE COPY
  // The home answers every open atomic, so none of them may come from the engine.
  function void reset_answer();
    answered_by_home += open.num();
    open.delete();
  endfunction

  // END OF TEST
  function void final_line(line_addr_t line, line_t data, bit poison);
    touch(line);
    if (poison != poisoned[line])
      error($sformatf("line %h ends with poison %0d, expected %0d", line, poison, poisoned[line]));
    else if (!poison && data != image[line])
      error($sformatf("line %h ends as %h, expected %h", line, data, image[line]));
  endfunction

  function void final_open();
    foreach (open[key])
    error($sformatf(
          "%s %s at %h from %0d.%0d tag %0d accepted in cycle %0d, never answered",
          open[key].req.op.name(),
          open[key].req.amo.name(),
          open[key].req.addr,
          open[key].req.src.socket,
          open[key].req.src.agent,
          open[key].req.tag,
          open[key].accepted
          ));
  endfunction
endclass
