// One direction of an inter-socket link: in order, fixed or random latency,
// with one chosen message dropped, duplicated or held back as a fault.
class tb_link;
  int unsigned source;
  int unsigned destination;
  tb_cfg cfg;
  tb_delay_q #(link_flit_t) wire_q;
  int unsigned fault_seen = 0;
  bit fault_done = 1'b0;
  int unsigned dropped = 0;
  int unsigned duplicated = 0;
  epoch_t fault_epoch;
  longint fault_at = -1;
  bit replayed_epoch[int];  // epochs of replayed messages that the master reports
  bit last_replayed = 1'b0;
  seq_t last_seq;

  // held message
  bit hold_armed = 1'b0;
  msg_type_e hold_type;
  bit holding = 1'b0;
  link_flit_t held;
  longint held_at;
  int unsigned released = 0;
  bit release_pending = 1'b0;
  bit delivered_held = 1'b0;  // the last flit delivered is the released one

  // Init numbered above 0 and sent afresh, as after the sender declared the link down
  int unsigned down_inits = 0;

  function new(tb_cfg cfg, int unsigned source, int unsigned destination);
    this.cfg = cfg;
    this.source = source;
    this.destination = destination;
    wire_q = new();
  endfunction

  function int unsigned latency();
    if (cfg.link_latency_fixed[source][destination] != 0)
      return cfg.link_latency_fixed[source][destination];
    return $urandom_range(cfg.link_latency_max, cfg.link_latency_min);
  endfunction

  // Flit leaving the sender at cycle now
  function void send(link_flit_t flit, longint now);
    longint when;
    if (flit.msg_valid && flit.msg.mtype == MsgInit && !flit.replayed && flit.seq != '0)
      down_inits++;
    if (cfg.link_cut[source][destination]) return;

    // The receiver keeps acknowledging, so only the sender's end can go down.
    if (cfg.message_cut[source][destination] && flit.msg_valid) begin
      if (!flit.ack_valid) return;
      flit.msg_valid = 1'b0;
      flit.msg = '0;
    end
    when = now + latency();

    // The master reports every replayed message it receives, but of a replay
    // round it sends only the first. A replayed Unlock is the commit of its
    // epoch and aborts nothing.
    if (flit.msg_valid) begin
      if (flit.replayed && (destination == cfg.master || cfg.is_relay(
              destination
          ) || !(last_replayed && flit.seq == last_seq + 1'b1)) &&
              !(flit.msg.mtype inside {MsgLockReq, MsgDeny, MsgUnlock, MsgInit, MsgInitAck}))
        replayed_epoch[int'(flit.msg.epoch)] = 1'b1;
      last_replayed = flit.replayed;
      last_seq = flit.seq;
    end

    // The first copy of the chosen message leaves the wire until released.
    if (hold_armed && flit.msg_valid && !flit.replayed && flit.msg.mtype == hold_type) begin
      hold_armed = 1'b0;
      holding = 1'b1;
      held = flit;
      held_at = now;
      dropped++;
      return;
    end
    if (cfg.ack_drop && source == cfg.ack_drop_source && destination == cfg.ack_drop_destination)
    begin
      flit.ack_valid = 1'b0;
      if (!flit.msg_valid) return;
    end
    if (cfg.fault_enable && !fault_done && source == cfg.fault_source &&
        destination == cfg.fault_destination && flit.msg_valid && !flit.replayed &&
        flit.msg.mtype == cfg.fault_type) begin
      fault_seen++;
      if (fault_seen == cfg.fault_occurrence) begin
        fault_done  = 1'b1;
        fault_epoch = flit.msg.epoch;
        fault_at    = now;
        if (cfg.fault_duplicate) begin
          duplicated++;
          wire_q.push(flit, when);
          wire_q.push(flit, when + 1);
        end else begin
          dropped++;
        end
        return;
      end
    end
    wire_q.push(flit, when);
  endfunction

  function void hold_next(msg_type_e mtype);
    hold_type  = mtype;
    hold_armed = 1'b1;
  endfunction

  // The held flit enters the wire behind what is already on it, unchanged.
  function void release_held(longint now);
    if (!holding) return;
    holding = 1'b0;
    released++;
    release_pending = 1'b1;
    wire_q.push(held, now + latency());
  endfunction

  function bit deliver(longint now, output link_flit_t flit);
    if (!wire_q.ready(now)) return 1'b0;
    flit = wire_q.front();
    wire_q.pop();
    delivered_held = release_pending && flit == held;
    if (delivered_held) release_pending = 1'b0;
    return 1'b1;
  endfunction
endclass
