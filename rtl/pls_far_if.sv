// Chain bookkeeping and payload traffic between the far tracker and the execute pipeline.
interface pls_far_if;
  import pls_pkg::*;
  import pls_far_pkg::*;

  // Payload array write, one per accepted atomic
  logic         store_valid;
  far_id_t      store_entry;
  far_payload_t store_payload;

  // Step of the atomic leaving the ALU stage
  logic         step_valid;
  far_id_t      step_entry;
  line_addr_t   step_line;
  logic         step_forward;  // a later atomic of the chain takes the line
  far_id_t      step_next;
  logic         step_link;  // that atomic joins in this cycle
  far_payload_t link_payload;

  // Line of a chain head whose read data is next
  far_id_t      head_entry;
  line_addr_t   head_line;

  logic         hold;  // a chain head has waited too long for the ALU

  modport track(
      output store_valid,
      output store_entry,
      output store_payload,
      input step_valid,
      input step_entry,
      input step_line,
      output step_forward,
      output step_next,
      output step_link,
      output link_payload,
      input head_entry,
      output head_line,
      input hold
  );
  modport exec(
      input store_valid,
      input store_entry,
      input store_payload,
      output step_valid,
      output step_entry,
      output step_line,
      input step_forward,
      input step_next,
      input step_link,
      input link_payload,
      output head_entry,
      input head_line,
      output hold
  );
endinterface
