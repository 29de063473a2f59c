// Types and byte-lane helpers of the far-atomics engine.
package pls_far_pkg;
  import pls_pkg::*;

  localparam int unsigned LaneOffsetW = $clog2(OperandBytes);
  localparam int unsigned FarCountW = FarIdW + 1;

  typedef logic [LineOffsetW-1:0] line_offset_t;
  typedef logic [LaneOffsetW-1:0] lane_offset_t;
  typedef logic [OperandBytes-1:0] operand_be_t;
  typedef logic [FarCountW-1:0] far_count_t;
  typedef logic [FarTrackers-1:0] far_vec_t;

  // One atomic as kept in the payload array
  typedef struct packed {
    amo_op_e      amo;
    amo_size_e    size;
    line_offset_t offset;
    operand_t     operand;
    operand_t     compare;
    node_t        src;
    tag_t         tag;
  } far_payload_t;

  // Accepted atomic waiting for its tracker entry
  typedef struct packed {
    fab_op_e      op;
    line_addr_t   line;
    far_payload_t payload;
  } far_arrival_t;

  // Atomic answered without touching memory
  typedef struct packed {
    node_t       dst;
    tag_t        tag;
    rsp_status_e status;
  } far_reject_t;

  // REQUEST CHECK
  function automatic rsp_status_e far_status(fab_op_e op, amo_op_e amo, amo_size_e size,
                                             lane_offset_t offset);
    logic misaligned;
    unique case (size)
      Size1:   misaligned = 1'b0;
      Size2:   misaligned = offset[0];
      Size4:   misaligned = offset[1:0] != '0;
      Size8:   misaligned = offset[2:0] != '0;
      default: misaligned = offset[3:0] != '0;
    endcase

    if (op != OpAtomic || amo > AmoCas || size > Size16 || misaligned) begin
      return RspError;
    end
    if (size == Size16 && amo != AmoCas) begin
      return RspUnsupported;
    end
    return RspOk;
  endfunction

  // LANE HELPERS
  function automatic operand_be_t size_bytes(amo_size_e size);
    unique case (size)
      Size1:   return operand_be_t'(16'h0001);
      Size2:   return operand_be_t'(16'h0003);
      Size4:   return operand_be_t'(16'h000f);
      Size8:   return operand_be_t'(16'h00ff);
      default: return operand_be_t'(16'hffff);
    endcase
  endfunction

  function automatic operand_t size_mask(amo_size_e size);
    operand_be_t bytes;
    operand_t    mask;
    bytes = size_bytes(size);
    for (int unsigned i = 0; i < OperandBytes; i++) begin
      mask[8*i+:8] = {8{bytes[i]}};
    end
    return mask;
  endfunction

  // Bytes of the operand within its line
  function automatic line_be_t operand_line_be(line_offset_t offset, amo_size_e size);
    line_be_t be;
    be = '0;
    be[offset[LineOffsetW-1:LaneOffsetW]*OperandBytes+:OperandBytes] = size_bytes(size) <<
        offset[LaneOffsetW-1:0];
    return be;
  endfunction

  // Old value, right-aligned. The offset is aligned to the size, so only the
  // lane select and an in-lane shift are needed.
  function automatic operand_t line_extract(line_t line, line_offset_t offset, amo_size_e size);
    operand_t lane;
    lane = line[offset[LineOffsetW-1:LaneOffsetW]*OperandW+:OperandW];
    return (lane >> {offset[LaneOffsetW-1:0], 3'b000}) & size_mask(size);
  endfunction

  // The low bytes of the value repeated across one lane, so that every byte of
  // the line takes its new value from the same lane position.
  function automatic operand_t lane_repeat(operand_t value, amo_size_e size);
    unique case (size)
      Size1:   return {(OperandBytes) {value[7:0]}};
      Size2:   return {(OperandBytes / 2) {value[15:0]}};
      Size4:   return {(OperandBytes / 4) {value[31:0]}};
      Size8:   return {(OperandBytes / 8) {value[63:0]}};
      default: return value;
    endcase
  endfunction

  function automatic line_t line_merge(line_t line, operand_t lane_value, line_be_t be);
    line_t merged;
    for (int unsigned i = 0; i < LineBytes; i++) begin
      merged[8*i+:8] = be[i] ? lane_value[8*(i%OperandBytes)+:8] : line[8*i+:8];
    end
    return merged;
  endfunction

endpackage
