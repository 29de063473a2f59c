// Register-file wrapper with one write port and one registered read port.
module pls_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input logic clk,

    input logic             write_en,
    input logic [AddrW-1:0] write_addr,
    input logic [WIDTH-1:0] write_data,

    input  logic             read_en,
    input  logic [AddrW-1:0] read_addr,
    output logic [WIDTH-1:0] read_data
);

  // BEHAVIOURAL ARRAY
  // Stands in for the platform macro in simulation. A read of the address
  // written in the same cycle returns the old contents, as the macro does.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (write_en) begin
      mem[write_addr] <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_data <= mem[read_addr];
    end
  end

endmodule
