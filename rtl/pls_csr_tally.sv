// Per-tenant event counters in RAM, one read-modify-write per event.
module pls_csr_tally
  import pls_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned AMOUNT_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                   event_valid,
    input tenant_t                event_tenant,
    input logic    [AMOUNT_W-1:0] event_amount,

    input  logic                read_en,
    input  tenant_t             read_tenant,
    output logic    [WIDTH-1:0] read_data     // one cycle after read_en
);

  typedef logic [WIDTH-1:0] count_t;

  // WRITTEN TENANTS
  // The RAM is not cleared at reset. A tenant reads as zero until its first
  // event after reset writes it.
  logic    [NumTenants-1:0] written_q;

  // UPDATE PIPELINE
  // The event reads its count, and the sum is written in the next cycle. A
  // second event of that tenant in the next cycle reads the old count, so the
  // last sum is forwarded to it.
  logic                     update_valid_q;
  tenant_t                  update_tenant_q;
  logic    [  AMOUNT_W-1:0] update_amount_q;
  logic                     update_written_q;
  logic                     last_valid_q;
  tenant_t                  last_tenant_q;
  count_t                   last_sum_q;
  count_t                   update_read;
  count_t                   update_base;
  count_t                   update_sum;

  // Both copies are forced into the register-file macros although they are
  // under the wrapper's threshold. In flops they made the unit too large to
  // lay out.
  pls_ram_1r1w #(
      .WIDTH      (WIDTH),
      .DEPTH      (NumTenants),
      .FORCE_MACRO(1'b1)
  ) u_update_copy (
      .clk       (clk),
      .write_en  (update_valid_q),
      .write_addr(update_tenant_q),
      .write_data(update_sum),
      .read_en   (event_valid),
      .read_addr (event_tenant),
      .read_data (update_read)
  );

  always_comb begin
    if (last_valid_q && last_tenant_q == update_tenant_q) begin
      update_base = last_sum_q;
    end else if (update_written_q) begin
      update_base = update_read;
    end else begin
      update_base = '0;
    end
    update_sum = update_base + count_t'(update_amount_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q        <= '0;
      update_valid_q   <= 1'b0;
      update_tenant_q  <= '0;
      update_amount_q  <= '0;
      update_written_q <= 1'b0;
      last_valid_q     <= 1'b0;
      last_tenant_q    <= '0;
      last_sum_q       <= '0;
    end else begin
      update_valid_q   <= event_valid;
      update_tenant_q  <= event_tenant;
      update_amount_q  <= event_amount;
      update_written_q <= written_q[event_tenant];
      last_valid_q     <= update_valid_q;
      last_tenant_q    <= update_tenant_q;
      last_sum_q       <= update_sum;
      if (update_valid_q) begin
        written_q[update_tenant_q] <= 1'b1;
      end
    end
  end

  // REGISTER COPY
  // Register reads have a copy of their own, written with every sum, so a read
  // never waits for an event and an event never waits for a read.
  count_t view_read;
  logic   view_written_q;

  pls_ram_1r1w #(
      .WIDTH      (WIDTH),
      .DEPTH      (NumTenants),
      .FORCE_MACRO(1'b1)
  ) u_view_copy (
      .clk       (clk),
      .write_en  (update_valid_q),
      .write_addr(update_tenant_q),
      .write_data(update_sum),
      .read_en   (read_en),
      .read_addr (read_tenant),
      .read_data (view_read)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      view_written_q <= 1'b0;
    end else if (read_en) begin
      view_written_q <= written_q[read_tenant];
    end
  end

  assign read_data = view_written_q ? view_read : '0;

endmodule
