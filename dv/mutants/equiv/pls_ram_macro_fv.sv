// Formal harness comparing the RAM wrapper on the register-file macro model with its array.
module pls_ram_macro_fv #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // FREE INPUTS
    input logic             write_en,
    input logic [AddrW-1:0] write_addr,
    input logic [WIDTH-1:0] write_data,
    input logic             read_en,
    input logic [AddrW-1:0] read_addr
);

  // BOTH BODIES
  logic [WIDTH-1:0] macro_data;
  logic [WIDTH-1:0] array_data;

  pls_ram_1r1w #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .FORCE_MACRO(1'b1)
  ) u_macro_body (
      .clk       (clk),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (macro_data)
  );

  pls_ram_1r1w #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .FORCE_MACRO(1'b0)
  ) u_array_body (
      .clk       (clk),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (array_data)
  );

  // WRITTEN ROWS
  // Power-up contents differ between the bodies, so only rows written since
  // the last reset are compared, as the tally masks every other row.
  logic [DEPTH-1:0] written = '0;
  logic             compare_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written   <= '0;
      compare_q <= 1'b0;
    end else begin
      if (read_en) compare_q <= written[read_addr];
      if (write_en) written[write_addr] <= 1'b1;
    end
  end

  always_comb begin
    if (compare_q) assert (macro_data == array_data);
  end

endmodule
