// Register-file wrapper with one write port and one registered read port.
module pls_ram_1r1w #(
    parameter  int unsigned WIDTH       = 32,
    parameter  int unsigned DEPTH       = 16,
    parameter  bit          FORCE_MACRO = 1'b0,          // macro at any size when macros are on
    localparam int unsigned AddrW       = $clog2(DEPTH)
) (
    input logic clk,

    input logic             write_en,
    input logic [AddrW-1:0] write_addr,
    input logic [WIDTH-1:0] write_data,

    input  logic             read_en,
    input  logic [AddrW-1:0] read_addr,
    output logic [WIDTH-1:0] read_data
);

  // With macros on, arrays over 4,096 bits and FORCE_MACRO instances go to the
  // platform's register-file macros
`ifdef PLS_RAM_MACROS
  localparam bit MacrosOn = 1'b1;
`else
  localparam bit MacrosOn = 1'b0;
`endif
  localparam bit UseMacro = MacrosOn && (FORCE_MACRO || (WIDTH * DEPTH) > 4096);

  if (!UseMacro) begin : g_array

    // BEHAVIOURAL ARRAY
    // A read of the address written in the same cycle returns the old
    // contents, as the macro does.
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

  end else begin : g_macro

    // MACRO TILING
    // The smallest ASAP7 register file that holds the depth is tiled across
    // the width, and banked by the upper address bits past 128 rows. The
    // macros keep their read data while ren_in is low, which the read port's
    // hold behaviour relies on.
    localparam int unsigned MacroDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned MacroWidth = (DEPTH <= 32) ? 46 : 64;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Banks = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned PaddedW = Columns * MacroWidth;

    typedef logic [MacroAddrW-1:0] row_t;
    typedef logic [BankW-1:0] bank_t;
    typedef logic [PaddedW-1:0] word_t;

    row_t write_row;
    row_t read_row;
    bank_t write_bank;
    bank_t read_bank;
    bank_t read_bank_q;
    word_t write_word;
    word_t bank_data[Banks];

    assign write_row  = row_t'(write_addr);
    assign read_row   = row_t'(read_addr);
    assign write_word = word_t'(write_data);

    if (Banks > 1) begin : g_bank_select
      assign write_bank = bank_t'(write_addr >> MacroAddrW);
      assign read_bank  = bank_t'(read_addr >> MacroAddrW);
    end else begin : g_one_bank
      assign write_bank = '0;
      assign read_bank  = '0;
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_bank_q <= read_bank;
      end
    end

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic bank_write;
      logic bank_read;

      assign bank_write = write_en && (write_bank == bank_t'(b));
      assign bank_read  = read_en && (read_bank == bank_t'(b));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (MacroDepth == 32) begin : g_rf32
          fakeregfile_32x46 u_macro (
              .rdata_out(bank_data[b][c*MacroWidth+:MacroWidth]),
              .raddr_in (read_row),
              .ren_in   (bank_read),
              .wdata_in (write_word[c*MacroWidth+:MacroWidth]),
              .waddr_in (write_row),
              .wen_in   (bank_write),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else if (MacroDepth == 64) begin : g_rf64
          fakeregfile_64x64 u_macro (
              .rdata_out(bank_data[b][c*MacroWidth+:MacroWidth]),
              .raddr_in (read_row),
              .ren_in   (bank_read),
              .wdata_in (write_word[c*MacroWidth+:MacroWidth]),
              .waddr_in (write_row),
              .wen_in   (bank_write),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else begin : g_rf128
          fakeregfile_128x64 u_macro (
              .rdata_out(bank_data[b][c*MacroWidth+:MacroWidth]),
              .raddr_in (read_row),
              .ren_in   (bank_read),
              .wdata_in (write_word[c*MacroWidth+:MacroWidth]),
              .waddr_in (write_row),
              .wen_in   (bank_write),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end
      end
    end

    word_t read_word;
    logic  unused_padding;  // columns past WIDTH have no reader

    assign read_word      = bank_data[read_bank_q];
    assign read_data      = read_word[WIDTH-1:0];
    assign unused_padding = ^read_word;

  end

endmodule
