module tb_pls_csr_tally;
  import pls_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned WideW = 64;
  localparam int unsigned NarrowW = 32;

  typedef logic [WideW-1:0] wide_t;
  typedef logic [NarrowW-1:0] narrow_t;

  logic clk;
  logic rst_n;

  logic event_valid;
  tenant_t event_tenant;
  qcount_t event_amount;
  logic read_en;
  tenant_t read_tenant;
  wide_t wide_data;
  narrow_t narrow_data;

  int unsigned seed;
  int unsigned checks;
  int unsigned errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DEVICES UNDER TEST
  pls_csr_tally #(
      .WIDTH   (WideW),
      .AMOUNT_W(QuiesceCountW)
  ) u_wide (
      .clk         (clk),
      .rst_n       (rst_n),
      .event_valid (event_valid),
      .event_tenant(event_tenant),
      .event_amount(event_amount),
      .read_en     (read_en),
      .read_tenant (read_tenant),
      .read_data   (wide_data)
  );

  pls_csr_tally #(
      .WIDTH   (NarrowW),
      .AMOUNT_W(1)
  ) u_narrow (
      .clk         (clk),
      .rst_n       (rst_n),
      .event_valid (event_valid),
      .event_tenant(event_tenant),
      .event_amount(1'b1),
      .read_en     (read_en),
      .read_tenant (read_tenant),
      .read_data   (narrow_data)
  );

  // REFERENCE MODEL
  // A read sees the events at least two cycles older than its own cycle,
  // because a sum is written one cycle after its event and a read of a row
  // being written returns the old contents.
  wide_t   wide_count  [NumTenants];
  narrow_t narrow_count[NumTenants];
  wide_t   wide_seen   [NumTenants];
  narrow_t narrow_seen [NumTenants];
  wide_t   wide_expect;
  narrow_t narrow_expect;
  logic    check_due;

  function automatic tenant_t pick_tenant();
    // Half of the picks go to three tenants, so events and reads collide
    return ($urandom % 2 == 0) ? tenant_t'($urandom % 3) : tenant_t'($urandom);
  endfunction

  task automatic clear_model();
    for (int t = 0; t < NumTenants; t++) begin
      wide_count[t]   = '0;
      narrow_count[t] = '0;
      wide_seen[t]    = '0;
      narrow_seen[t]  = '0;
    end
  endtask

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    check_due = 1'b0;
    clear_model();

    rst_n = 1'b0;
    event_valid = 1'b0;
    event_tenant = '0;
    event_amount = '0;
    read_en = 1'b0;
    read_tenant = '0;
    repeat (4) @(posedge clk);

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // CHECK LAST READ
      if (check_due) begin
        checks++;
        if (wide_data !== wide_expect || narrow_data !== narrow_expect) begin
          errors++;
          if (errors <= 10) begin
            $display("FAIL cycle %0d: wide %h expected %h, narrow %h expected %h", cycle,
                     wide_data, wide_expect, narrow_data, narrow_expect);
          end
        end
      end

      // STIMULUS
      rst_n = ($urandom % 5000) != 0;
      event_valid = ($urandom % 4) != 0;
      event_tenant = pick_tenant();
      event_amount = ($urandom % 8 == 0) ? '1 : qcount_t'($urandom % 4096);
      read_en = ($urandom % 3) == 0;
      read_tenant = pick_tenant();

      // MODEL UPDATE
      @(posedge clk);
      check_due = read_en && rst_n;
      wide_expect = wide_seen[read_tenant];
      narrow_expect = narrow_seen[read_tenant];
      if (!rst_n) begin
        clear_model();
      end else begin
        for (int t = 0; t < NumTenants; t++) begin
          wide_seen[t]   = wide_count[t];
          narrow_seen[t] = narrow_count[t];
        end
        if (event_valid) begin
          wide_count[event_tenant] += wide_t'(event_amount);
          narrow_count[event_tenant] += narrow_t'(1);
        end
      end
    end

    if (errors != 0 || checks == 0) begin
      $display("RESULT FAIL: %0d mismatches in %0d reads", errors, checks);
      $fatal(1, "pls_csr_tally mismatches");
    end
    $display("RESULT PASS: %0d reads", checks);
    $finish;
  end

endmodule
