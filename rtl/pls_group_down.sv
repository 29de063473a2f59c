// Downward queues of the relay, one per member, and the choice among their heads.
module pls_group_down
  import pls_pkg::*;
#(
    parameter  int unsigned SLOTS  = MaxGroupSockets,
    parameter  int unsigned DEPTH  = GroupDownDepth,
    localparam int unsigned SlotW  = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [SLOTS-1:0] clear,  // master's Init, or the member's link went down

    // PUSHES, THE RESENT ABORT AHEAD OF THE MASTER'S MESSAGE
    input logic      [SLOTS-1:0] resend_valid,
    input lock_msg_t             resend_msg,
    input logic      [SLOTS-1:0] forward_valid,
    input lock_msg_t             forward_msg,

    // HEAD CHOICE
    input  logic      [SLOTS-1:0] open,        // member answered and its link has room
    input  logic                  take,        // the chosen head leaves this cycle
    output logic                  pick_valid,
    output logic      [SlotW-1:0] pick_slot,
    output lock_msg_t             pick_msg,

    output logic [SLOTS-1:0][CountW-1:0] count,
    output logic [SLOTS-1:0]             overflow
);

  logic      [SLOTS-1:0] head_valid;
  lock_msg_t [SLOTS-1:0] head_msg;
  logic      [SLOTS-1:0] pop;
  logic      [SlotW-1:0] next_q;  // round-robin start

  // MEMBER QUEUES
  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    pls_group_queue #(
        .T     (lock_msg_t),
        .DEPTH (DEPTH),
        .PUSHES(2)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (clear[k]),
        .push_valid({forward_valid[k], resend_valid[k]}),
        .push_data ({forward_msg, resend_msg}),
        .out_valid (head_valid[k]),
        .out_ready (pop[k]),
        .out_data  (head_msg[k]),
        .count     (count[k]),
        .overflow  (overflow[k])
    );
  end

  // ROUND ROBIN
  always_comb begin
    logic [SlotW:0] candidate;
    pick_valid = 1'b0;
    pick_slot  = next_q;
    for (int i = 0; i < SLOTS; i++) begin
      candidate = (SlotW + 1)'(next_q) + (SlotW + 1)'(i);
      if (candidate >= (SlotW + 1)'(SLOTS)) candidate = candidate - (SlotW + 1)'(SLOTS);
      if (!pick_valid && head_valid[candidate[SlotW-1:0]] && open[candidate[SlotW-1:0]]) begin
        pick_valid = 1'b1;
        pick_slot  = candidate[SlotW-1:0];
      end
    end
  end

  assign pick_msg = head_msg[pick_slot];

  always_comb begin
    pop = '0;
    if (take && pick_valid) pop[pick_slot] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (take && pick_valid) begin
      next_q <= (pick_slot == SlotW'(SLOTS - 1)) ? '0 : pick_slot + 1'b1;
    end
  end

endmodule
