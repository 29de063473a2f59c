// Flop queue of the relay that takes several ordered pushes per cycle and can be cleared.
module pls_group_queue #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PUSHES = 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // empty the queue before this cycle's pushes

    input logic [PUSHES-1:0] push_valid,  // port 0 is oldest
    input T     [PUSHES-1:0] push_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data,

    output logic [CountW-1:0] count,
    output logic              overflow  // a push found no free entry and was dropped
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned SumW = $clog2(2 * DEPTH + PUSHES + 1);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [SumW-1:0] sum_t;

  T                  mem_q       [DEPTH];
  ptr_t              read_ptr_q;
  ptr_t              write_ptr_q;
  logic [CountW-1:0] count_q;

  logic              pop;
  sum_t              kept;
  ptr_t              base;
  logic [PUSHES-1:0] write_en;
  ptr_t [PUSHES-1:0] write_ptr;
  sum_t              taken;

  function automatic ptr_t wrap(sum_t value);
    return (value >= sum_t'(DEPTH)) ? ptr_t'(value - sum_t'(DEPTH)) : ptr_t'(value);
  endfunction

  // PLACEMENT
  assign pop  = out_valid && out_ready && !clear;
  assign kept = clear ? '0 : sum_t'(count_q) - sum_t'(pop);
  assign base = clear ? '0 : write_ptr_q;

  always_comb begin
    sum_t offset;
    offset    = '0;
    write_en  = '0;
    write_ptr = '0;
    overflow  = 1'b0;
    for (int p = 0; p < PUSHES; p++) begin
      if (push_valid[p]) begin
        if (kept + offset < sum_t'(DEPTH)) begin
          write_en[p]  = 1'b1;
          write_ptr[p] = wrap(sum_t'(base) + offset);
          offset       = offset + 1'b1;
        end else begin
          overflow = 1'b1;
        end
      end
    end
    taken = offset;
  end

  // STORAGE
  always_ff @(posedge clk) begin
    for (int p = 0; p < PUSHES; p++) begin
      if (write_en[p]) mem_q[write_ptr[p]] <= push_data[p];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      count_q     <= CountW'(kept + taken);
      write_ptr_q <= wrap(sum_t'(base) + taken);
      if (clear) begin
        read_ptr_q <= '0;
      end else if (pop) begin
        read_ptr_q <= wrap(sum_t'(read_ptr_q) + 1'b1);
      end
    end
  end

  assign out_valid = count_q != '0;
  assign out_data  = mem_q[read_ptr_q];
  assign count     = count_q;

endmodule
