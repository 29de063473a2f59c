// Upward queues of the relay, LockReq apart from its answers, Unlock and Fault.
module pls_group_up
  import pls_pkg::*;
#(
    parameter int unsigned SLOTS = MaxGroupSockets,
    parameter int unsigned LOCKREQ_DEPTH = MaxGroupSockets * NumClusters,
    parameter int unsigned ACK_DEPTH = 16,
    parameter int unsigned FAULT_LIMIT = 8,  // replay Faults taken only below this level
    localparam int unsigned Replays = 2 * SLOTS,
    localparam int unsigned AckPushes = SLOTS + Replays + 1,
    localparam int unsigned LockReqCountW = $clog2(LOCKREQ_DEPTH + 1),
    localparam int unsigned AckCountW = $clog2(ACK_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // master's Init

    // LOCKREQ
    input  logic      [SLOTS-1:0] lockreq_valid,
    input  lock_msg_t [SLOTS-1:0] lockreq_msg,
    output logic                  lockreq_head_valid,
    output lock_msg_t             lockreq_head,
    input  logic                  lockreq_take,
    output logic                  lockreq_dropped,     // cleared while holding LockReqs

    // ANSWERS, UNLOCK AND FAULT, IN ORDER: MEMBERS, REPLAY FAULTS, ANSWER
    input  logic      [  SLOTS-1:0] member_valid,
    input  lock_msg_t [  SLOTS-1:0] member_msg,
    input  logic      [Replays-1:0] replay_valid,
    input  lock_msg_t [Replays-1:0] replay_msg,
    input  logic                    answer_valid,
    input  lock_msg_t               answer_msg,
    output logic      [Replays-1:0] replay_refused,
    output logic                    ack_head_valid,
    output lock_msg_t               ack_head,
    input  logic                    ack_take,

    output logic [LockReqCountW-1:0] lockreq_count,
    output logic                     lockreq_overflow,
    output logic [    AckCountW-1:0] ack_count,
    output logic                     ack_overflow
);

  // A queued LockReq keeps only the fields the master reads
  typedef struct packed {
    socket_t     src;
    requester_t  requester;
    tenant_t     tenant;
    lock_class_e lclass;
  } lockreq_t;

  lockreq_t [SLOTS-1:0] lockreq_in;
  lockreq_t             lockreq_out;

  // LOCKREQ QUEUE
  for (genvar k = 0; k < SLOTS; k++) begin : g_lockreq
    assign lockreq_in[k] = '{
            src: lockreq_msg[k].src,
            requester: lockreq_msg[k].requester,
            tenant: lockreq_msg[k].tenant,
            lclass: lockreq_msg[k].lclass
        };
  end

  pls_group_queue #(
      .T     (lockreq_t),
      .DEPTH (LOCKREQ_DEPTH),
      .PUSHES(SLOTS)
  ) u_lockreq (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(lockreq_valid & {SLOTS{!clear}}),
      .push_data (lockreq_in),
      .out_valid (lockreq_head_valid),
      .out_ready (lockreq_take),
      .out_data  (lockreq_out),
      .count     (lockreq_count),
      .overflow  (lockreq_overflow)
  );

  always_comb begin
    lockreq_head           = '0;
    lockreq_head.mtype     = MsgLockReq;
    lockreq_head.src       = lockreq_out.src;
    lockreq_head.requester = lockreq_out.requester;
    lockreq_head.tenant    = lockreq_out.tenant;
    lockreq_head.lclass    = lockreq_out.lclass;
  end

  assign lockreq_dropped = clear && (lockreq_count != '0 || lockreq_valid != '0);

  // ACKNOWLEDGEMENT QUEUE
  // Replay Faults stop at FAULT_LIMIT entries, so answers and Unlocks always
  // find room while the upward link is slow. A replay Fault counts the entries
  // in use and the replay Faults ahead of it in the same cycle. What arrives in
  // the cycle of the master's Init is dropped with the queues.
  logic      [AckPushes-1:0] ack_push;
  lock_msg_t [AckPushes-1:0] ack_data;

  always_comb begin
    logic [AckCountW:0] level;
    level = (AckCountW + 1)'(ack_count);
    for (int r = 0; r < Replays; r++) begin
      replay_refused[r] = replay_valid[r] && level >= (AckCountW + 1)'(FAULT_LIMIT);
      level = level + (AckCountW + 1)'(replay_valid[r]);
    end
  end

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      ack_push[k] = member_valid[k];
      ack_data[k] = member_msg[k];
    end
    for (int r = 0; r < Replays; r++) begin
      ack_push[SLOTS+r] = replay_valid[r] && !replay_refused[r];
      ack_data[SLOTS+r] = replay_msg[r];
    end
    ack_push[AckPushes-1] = answer_valid;
    ack_data[AckPushes-1] = answer_msg;
  end

  pls_group_queue #(
      .T     (lock_msg_t),
      .DEPTH (ACK_DEPTH),
      .PUSHES(AckPushes)
  ) u_ack (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(ack_push & {AckPushes{!clear}}),
      .push_data (ack_data),
      .out_valid (ack_head_valid),
      .out_ready (ack_take),
      .out_data  (ack_head),
      .count     (ack_count),
      .overflow  (ack_overflow)
  );

endmodule
