// Valid/ready FIFO of any flit type, in flops or behind the RAM wrapper when large.
module pls_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data,

    output logic [CountW-1:0] count
);

  localparam int unsigned Width = $bits(T);
  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned RamBits = 4096;
  localparam bit UseRam = (Width * DEPTH) > RamBits;

  typedef logic [PtrW-1:0] ptr_t;

  logic              push;
  logic              pop;
  logic [CountW-1:0] count_q;
  ptr_t              write_ptr_q;
  ptr_t              read_ptr_q;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Ready and valid stay low through reset so that nothing moves while the
  // count is being cleared.
  assign in_ready = rst_n && (count_q < CountW'(DEPTH));
  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;
  assign count    = count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q     <= '0;
      write_ptr_q <= '0;
    end else begin
      count_q <= count_q + CountW'(push) - CountW'(pop);
      if (push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
    end
  end

  if (!UseRam) begin : g_flops

    // FLOP ARRAY
    T mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (push) begin
        mem_q[write_ptr_q] <= in_data;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_ptr_q <= '0;
      end else if (pop) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
    end

    assign out_valid = rst_n && (count_q != '0);
    assign out_data  = mem_q[read_ptr_q];

  end else begin : g_ram

    // RAM WITH A READ-AHEAD HEAD
    // The head entry sits in the RAM's read register. The next read is issued
    // in the cycle the head leaves, so one entry moves per cycle.
    logic              head_valid_q;
    logic [CountW-1:0] stored_q;  // entries in the RAM behind the head
    logic              read_en;
    logic [ Width-1:0] read_data;

    assign read_en = (stored_q != '0) && (!head_valid_q || pop);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_valid_q <= 1'b0;
        stored_q     <= '0;
        read_ptr_q   <= '0;
      end else begin
        head_valid_q <= read_en || (head_valid_q && !pop);
        stored_q     <= stored_q + CountW'(push) - CountW'(read_en);
        if (read_en) begin
          read_ptr_q <= next_ptr(read_ptr_q);
        end
      end
    end

    pls_ram_1r1w #(
        .WIDTH(Width),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk       (clk),
        .write_en  (push),
        .write_addr(write_ptr_q),
        .write_data(in_data),
        .read_en   (read_en),
        .read_addr (read_ptr_q),
        .read_data (read_data)
    );

    assign out_valid = rst_n && head_valid_q;
    assign out_data  = T'(read_data);

  end

endmodule
