// Byte placement of a locked operand that may straddle two lines.
module pls_rmw_lanes
  import pls_pkg::*;
(
    input logic [LineOffsetW-1:0] offset,  // first operand byte within line 0

    // READ SIDE
    input  logic     from_line1,  // read_line is line 1 of the pair
    input  line_t    read_line,
    output operand_t read_part,   // operand lanes taken from read_line
    output operand_t read_lanes,  // bit mask of those lanes

    // WRITE SIDE
    input  operand_t new_value,
    output line_t    write_line0,
    output line_t    write_line1
);

  localparam int unsigned WindowW = LineW + OperandW;

  logic [WindowW-1:0] read_window;
  logic [WindowW-1:0] write_window;
  logic [OperandBytes-1:0] line0_lanes;

  // LANES HELD BY LINE 0
  // Operand byte i sits in line 0 while offset + i stays below the line size.
  always_comb begin
    for (int unsigned i = 0; i < OperandBytes; i++) begin
      line0_lanes[i] = ({1'b0, offset} + (LineOffsetW + 1)'(i)) < (LineOffsetW + 1)'(LineBytes);
    end
  end

  // EXTRACT
  // Both lines are viewed as one window of line 0 followed by the low operand
  // bytes of line 1, and the operand starts at byte offset of that window.
  assign read_window = from_line1 ? {read_line[OperandW-1:0], {LineW{1'b0}}} :
                                    {{OperandW{1'b0}}, read_line};
  always_comb begin
    for (int unsigned i = 0; i < OperandBytes; i++) begin
      read_part[8*i+:8] = read_window[8*({1'b0, offset}+(LineOffsetW+1)'(i))+:8];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < OperandBytes; i++) begin
      read_lanes[8*i+:8] = {8{line0_lanes[i] ^ from_line1}};
    end
  end

  // PLACE
  assign write_window = {{LineW{1'b0}}, new_value} << {offset, 3'b000};
  assign write_line0  = write_window[LineW-1:0];
  assign write_line1  = {{(LineW - OperandW) {1'b0}}, write_window[LineW+:OperandW]};

endmodule
