// Collection of the members' StopAck, FlushAck and AbortAck into one answer per epoch.
module pls_group_collect
  import pls_pkg::*;
#(
    parameter int unsigned SLOTS = MaxGroupSockets
) (
    input logic    clk,
    input logic    rst_n,
    input socket_t socket_id,

    input logic [SLOTS-1:0] slot_used,

    // MESSAGES OF THIS CYCLE
    input logic                  master_valid,  // from the system master, forwarded or Init
    input lock_msg_t             master_msg,
    input logic      [SLOTS-1:0] ack_valid,     // a member's StopAck, FlushAck or AbortAck
    input lock_msg_t [SLOTS-1:0] ack_msg,
    input logic      [SLOTS-1:0] member_init,   // a member restarted

    output logic                  answer_valid,
    output lock_msg_t             answer_msg,
    output logic                  stale_ack,
    output logic                  aborting,      // AbortAck is being collected
    output lock_msg_t             abort_msg,     // the Abort being collected
    output epoch_t                epoch,
    output logic      [SLOTS-1:0] got
);

  typedef enum logic [2:0] {
    CollectIdle,
    CollectStop,
    CollectHold,   // epoch open, nothing collected
    CollectFlush,
    CollectAbort
  } collect_e;

  // Each slot keeps its own answer, so a member's restart takes it back
  typedef struct packed {
    logic    committed;
    logic    debt;
    logic    stuck_valid;
    socket_t stuck_socket;
    agent_t  stuck_agent;
  } answer_t;

  collect_e              phase_q;
  epoch_t                epoch_q;
  logic      [SLOTS-1:0] got_q;
  answer_t   [SLOTS-1:0] answer_q;
  lock_msg_t             abort_msg_q;

  msg_type_e             expect_type;
  logic                  collecting;
  logic      [SLOTS-1:0] counts;
  logic      [SLOTS-1:0] got_now;
  answer_t   [SLOTS-1:0] answer_now;
  answer_t               merged;
  logic                  complete;

  // MATCH
  always_comb begin
    unique case (phase_q)
      CollectStop:  expect_type = MsgStopAck;
      CollectFlush: expect_type = MsgFlushAck;
      default:      expect_type = MsgAbortAck;
    endcase
  end

  assign collecting = phase_q == CollectStop || phase_q == CollectFlush || phase_q == CollectAbort;

  always_comb begin
    stale_ack = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      counts[k] = ack_valid[k] && collecting && ack_msg[k].mtype == expect_type &&
          ack_msg[k].epoch == epoch_q && !got_q[k];
      if (ack_valid[k] && !counts[k]) stale_ack = 1'b1;
    end
  end

  // A restarted member answers the Abort again, so its earlier answer is cleared
  assign got_now  = (got_q & ~(member_init &{SLOTS{phase_q == CollectAbort}})) | counts;
  assign complete = collecting && (got_now & slot_used) == slot_used;

  // MERGE
  // Slots are in socket order, so the lowest slot is the lowest socket
  always_comb begin
    merged = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      answer_now[k] = answer_q[k];
      if (counts[k]) begin
        answer_now[k] = '{
            committed: ack_msg[k].committed,
            debt: ack_msg[k].debt,
            stuck_valid: ack_msg[k].stuck_valid,
            stuck_socket: msg_stuck_socket(ack_msg[k]),
            stuck_agent: ack_msg[k].stuck_agent
        };
      end
      if (got_now[k]) begin
        merged.committed = merged.committed | answer_now[k].committed;
        merged.debt      = merged.debt | answer_now[k].debt;
        if (answer_now[k].stuck_valid) begin
          merged.stuck_valid  = 1'b1;
          merged.stuck_socket = answer_now[k].stuck_socket;
          merged.stuck_agent  = answer_now[k].stuck_agent;
        end
      end
    end
  end

  // ANSWER
  always_comb begin
    answer_msg       = '0;
    answer_msg.mtype = expect_type;
    answer_msg.src   = socket_id;
    answer_msg.epoch = epoch_q;
    if (phase_q == CollectAbort) begin
      answer_msg.committed   = merged.committed;
      answer_msg.debt        = merged.debt;
      answer_msg.stuck_valid = merged.stuck_valid;
      answer_msg.stuck_agent = merged.stuck_agent;
      answer_msg             = msg_set_stuck_socket(answer_msg, merged.stuck_socket);
    end
  end

  assign answer_valid = complete;

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= CollectIdle;
      epoch_q <= '0;
      got_q   <= '0;
    end else begin
      got_q <= got_now;
      if (complete) begin
        phase_q <= CollectHold;
        got_q   <= '0;
      end

      // Members' messages of a cycle count before the master's
      if (master_valid) begin
        got_q <= '0;
        unique case (master_msg.mtype)
          MsgStopReq: begin
            phase_q <= CollectStop;
            epoch_q <= master_msg.epoch;
          end
          MsgFlush: begin
            phase_q <= CollectFlush;
            epoch_q <= master_msg.epoch;
          end
          MsgAbort: begin
            phase_q <= CollectAbort;
            epoch_q <= master_msg.epoch;
          end
          default: phase_q <= CollectIdle;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    answer_q <= answer_now;
    if (master_valid && master_msg.mtype == MsgAbort) abort_msg_q <= master_msg;
  end

  assign aborting  = phase_q == CollectAbort;
  assign abort_msg = abort_msg_q;
  assign epoch     = epoch_q;
  assign got       = got_q;

endmodule
