// Receive half of one messenger link with in-order delivery and Init handling.
module pls_xmsg_rx
  import pls_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input socket_t    peer_socket,
    input logic       link_valid,
    input link_flit_t link_flit,

    // OWN INIT, FROM THE TRANSMIT HALF
    input logic init_wait,
    input logic init_sent,
    input seq_t init_answer,
    input logic restart,     // link down, reported as a restart of the peer
    input logic start_over,  // link down or restarted by the relay

    // DELIVERY
    output logic      deliver_valid,
    output lock_msg_t deliver_msg,

    // TO THE TRANSMIT HALF
    output logic up,
    output seq_t expected,
    output logic ack_now,
    output logic ack_in_valid,
    output seq_t ack_in,
    output logic peer_init,
    output seq_t peer_init_seq,
    output logic peer_answered,
    output logic delivering,

    // REPLAY REPORT
    output logic      report_valid,
    output msg_type_e report_type,
    output epoch_t    report_epoch
);

  localparam seq_t SeqHalf = seq_t'(1 << (SeqW - 1));

  logic      up_q;
  seq_t      expected_q;
  logic      deliver_valid_q;
  lock_msg_t deliver_msg_q;
  logic      report_valid_q;
  msg_type_e report_type_q;
  epoch_t    report_epoch_q;

  logic      is_init;
  logic      is_answer;
  logic      fresh_answer;
  logic      in_order;
  logic      take;
  logic      accept;
  logic      deliver;

  // CLASSIFY
  assign is_init = link_valid && link_flit.msg_valid && link_flit.msg.mtype == MsgInit;
  assign is_answer = link_valid && link_flit.msg_valid && link_flit.msg.mtype == MsgInitAck;
  assign in_order = link_flit.seq == expected_q;

  // Every Init is a restart of the peer, duplicated or replayed ones too
  assign peer_init = is_init;
  assign peer_init_seq = link_flit.seq;

  // A fresh InitAck names the Init it answers in its acknowledgement field.
  // While our own Init is unanswered only the answer to exactly that Init
  // counts, because one that answers an earlier Init may still be in flight.
  // Once up, a fresh InitAck restarts this half at its sequence number unless
  // it lies behind the expected one, and a replayed InitAck counts only in
  // order.
  assign fresh_answer = is_answer && !link_flit.replayed &&
      (init_wait ? init_sent && link_flit.ack == init_answer :
       seq_t'(link_flit.seq - expected_q) < SeqHalf);
  assign peer_answered = fresh_answer && init_wait;

  assign take = link_valid && link_flit.msg_valid && !is_init && !fresh_answer && up_q;
  assign accept = take && in_order;
  assign deliver = peer_init || fresh_answer || (accept && !is_answer);
  assign delivering = deliver;

  // A duplicate or a gap is acknowledged at once
  assign ack_now = take && !in_order;

  assign ack_in_valid = link_valid && link_flit.ack_valid && up_q;
  assign ack_in = link_flit.ack;

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_q            <= 1'b0;
      expected_q      <= '0;
      deliver_valid_q <= 1'b0;
      report_valid_q  <= 1'b0;
    end else begin
      deliver_valid_q <= deliver || restart;
      report_valid_q  <= accept && !is_answer && link_flit.replayed;

      if (start_over) begin
        up_q <= 1'b0;
      end else if (fresh_answer) begin
        up_q <= 1'b1;
      end

      if (fresh_answer) begin
        expected_q <= link_flit.seq + 1'b1;
      end else if (peer_init && up_q) begin
        expected_q <= link_flit.seq + 1'b1;
      end else if (accept) begin
        expected_q <= expected_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    // A link that goes down reports the peer as restarted
    if (restart) begin
      deliver_msg_q       <= '0;
      deliver_msg_q.mtype <= MsgInit;
      deliver_msg_q.src   <= peer_socket;
    end else if (deliver) begin
      deliver_msg_q <= link_flit.msg;
    end
    if (accept) begin
      report_type_q  <= link_flit.msg.mtype;
      report_epoch_q <= link_flit.msg.epoch;
    end
  end

  // OUTPUTS
  assign up            = up_q;
  assign expected      = expected_q;
  assign deliver_valid = deliver_valid_q;
  assign deliver_msg   = deliver_msg_q;
  assign report_valid  = report_valid_q;
  assign report_type   = report_type_q;
  assign report_epoch  = report_epoch_q;

endmodule
