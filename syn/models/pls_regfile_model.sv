// Simulation body shared by the ASAP7 register-file macro models.
module pls_regfile_model #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    output logic [WIDTH-1:0] rdata_out,
    input  logic [AddrW-1:0] raddr_in,
    input  logic             ren_in,
    input  logic [WIDTH-1:0] wdata_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic             wen_in,
    input  logic [WIDTH-1:0] wmask_in,
    input  logic             rclk,
    input  logic             wclk
);

  logic [WIDTH-1:0] mem[DEPTH];

  // A read of the row written in the same cycle returns the old contents, and
  // the read data holds while ren_in is low.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
