// One bank of arbiter slots with its age matrix, wait counts and oldest eligible head.
module pls_arb_bank
  import pls_pkg::*;
#(
    parameter int unsigned SLOTS      = 64,
    parameter int unsigned WAIT_W     = 8,
    parameter bit          HEAD_STAGE = 1'b1  // register the head, else drive it from the slots
) (
    input logic clk,
    input logic rst_n,

    // Slot updates
    input logic    [SLOTS-1:0] queued,
    input logic    [SLOTS-1:0] queue_write,
    input logic    [SLOTS-1:0] clear,        // slots leaving in this cycle
    input socket_t [SLOTS-1:0] rank,         // position among same-cycle arrivals
    input logic                take,
    input logic                hold,         // no registered head in the next cycle

    // Payload and eligibility
    input tenant_t     [     SLOTS-1:0] tenant,
    input lock_class_e [     SLOTS-1:0] lclass,
    input logic        [NumTenants-1:0] eligible,

    // Head
    output logic                            head_valid,
    output logic        [$clog2(SLOTS)-1:0] head_slot,
    output tenant_t                         head_tenant,
    output lock_class_e                     head_class,
    output logic        [       WAIT_W-1:0] head_wait
);

  localparam int unsigned SlotW = $clog2(SLOTS);
  localparam int unsigned PairCount = SLOTS * (SLOTS - 1) / 2;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [SLOTS-1:0] slot_mask_t;
  typedef logic [WAIT_W-1:0] wait_t;

  if (SLOTS < 2 || (1 << SlotW) != SLOTS || WAIT_W < 1) begin : g_bad_size
    $error("pls_arb_bank: SLOTS must be a power of two and WAIT_W at least 1");
  end

  // Age pairs are kept for i < j only, set when slot i is older than slot j
  function automatic int unsigned pair_index(int unsigned i, int unsigned j);
    return i * SLOTS - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // STATE
  logic [PairCount-1:0] older_q;
  wait_t [SLOTS-1:0] wait_q;  // tenures waited, saturating

  // AGE MATRIX
  // An arriving slot is younger than every slot already queued. Two arrivals of
  // one cycle are ordered by their sockets' ranks.
  logic [PairCount-1:0] older_d;
  slot_mask_t older_than[SLOTS];  // bit j set when slot j is older

  for (genvar i = 0; i < SLOTS; i++) begin : g_row
    assign older_than[i][i] = 1'b0;
    for (genvar j = i + 1; j < SLOTS; j++) begin : g_pair
      localparam int unsigned Pair = pair_index(i, j);

      always_comb begin
        if (queue_write[i]) begin
          older_d[Pair] = queue_write[j] && rank[i] < rank[j];
        end else if (queue_write[j]) begin
          older_d[Pair] = 1'b1;
        end else begin
          older_d[Pair] = older_q[Pair];
        end
      end

      assign older_than[j][i] = older_q[Pair];
      assign older_than[i][j] = !older_q[Pair];
    end
  end

  // WAIT COUNTS
  wait_t [SLOTS-1:0] wait_d;

  always_comb begin
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (queue_write[i]) begin
        wait_d[i] = '0;
      end else if (take && queued[i] && wait_q[i] != '1) begin
        wait_d[i] = wait_q[i] + 1'b1;
      end else begin
        wait_d[i] = wait_q[i];
      end
    end
  end

  // OLDEST ELIGIBLE HEAD
  // The oldest eligible slot also has the largest wait count of the bank,
  // because a younger slot starts at zero and counts the same takes.
  slot_mask_t  candidate;
  slot_mask_t  winner;
  slot_t       winner_slot;
  tenant_t     winner_tenant;
  lock_class_e winner_class;
  wait_t       winner_wait;

  for (genvar i = 0; i < SLOTS; i++) begin : g_candidate
    assign candidate[i] = queued[i] && eligible[tenant[i]];
    assign winner[i] = candidate[i] && (candidate & older_than[i]) == '0;
  end

  always_comb begin
    winner_slot   = '0;
    winner_tenant = '0;
    winner_class  = lock_class_e'('0);
    winner_wait   = '0;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      winner_slot |= {SlotW{winner[i]}} & slot_t'(i);
      winner_tenant |= {TenantW{winner[i]}} & tenant[i];
      winner_class = lock_class_e'(winner_class | ({2{winner[i]}} & lclass[i]));
      winner_wait |= {WAIT_W{winner[i]}} & wait_q[i];
    end
  end

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q <= '0;
      wait_q  <= '0;
    end else begin
      older_q <= older_d;
      wait_q  <= wait_d;
    end
  end

  // HEAD
  if (HEAD_STAGE) begin : g_head_stage
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_valid <= 1'b0;
      end else begin
        head_valid <= winner != '0 && !hold;
      end
    end

    always_ff @(posedge clk) begin
      head_slot   <= winner_slot;
      head_tenant <= winner_tenant;
      head_class  <= winner_class;
      head_wait   <= winner_wait;
    end
  end else begin : g_head_direct
    // A head whose slot leaves in this cycle is not offered
    assign head_valid  = winner != '0 && (winner & clear) == '0;
    assign head_slot   = winner_slot;
    assign head_tenant = winner_tenant;
    assign head_class  = winner_class;
    assign head_wait   = winner_wait;
  end

endmodule
