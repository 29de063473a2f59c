// Flat-port shell of the register file for synthesis alone.
module pls_csr_syn
  import pls_pkg::*;
  import pls_reg_pkg::*;
  import pls_csr_map_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [        31:0] pwdata,
    input  logic [         3:0] pstrb,
    output logic [        31:0] prdata,
    output logic                pready,
    output logic                pslverr,

    output timer_cfg_t                      timers,
    output tenant_policy_t [NumTenants-1:0] policy,

    output logic                           write_valid,
    output tenant_t                        write_tenant,
    output bucket_field_e                  write_field,
    output depth_t                         write_data,
    output tenant_t                        view_tenant,
    input  bucket_cfg_t   [NumBuckets-1:0] view_cfg,
    input  level_t        [NumBuckets-1:0] view_level,

    input logic               trap_valid,
    input tenant_t            trap_tenant,
    input logic               count_valid,
    input tenant_t            count_tenant,
    input logic               deny_valid,
    input tenant_t            deny_tenant,
    input logic               intake_stale,
    input logic         [1:0] rmw_stray,
    input logic         [2:0] seq_stale,
    input logic         [2:0] seq_unexpected,
    input logic               local_stale,
    input logic               local_unexpected,
    input logic               abort_valid,
    input abort_cause_e       abort_cause,
    input logic               error_valid,
    input err_entry_t         error_entry,
    input logic         [3:0] error_more,
    input logic               error_fill,
    input logic               error_abort,

    input logic    grant_valid,
    input tenant_t grant_tenant,
    input logic    tenure_valid,
    input tenant_t tenure_tenant,
    input qcount_t tenure_cycles,

    input logic         replay_valid,
    input socket_t      replay_socket,
    input msg_type_e    replay_type,
    input epoch_t       replay_epoch,
    input socket_mask_t link_up,
    input socket_mask_t link_down,

    input logic        [NumHomeSlices-1:0] far_rsp_taken,
    input rsp_status_e [NumHomeSlices-1:0] far_rsp_status,

    output logic irq
);

  pls_regcfg_if regcfg ();
  pls_event_if events ();
  pls_budget_if budget ();
  pls_linkstat_if linkstat ();

  assign write_valid             = regcfg.write_valid;
  assign write_tenant            = regcfg.write_tenant;
  assign write_field             = regcfg.write_field;
  assign write_data              = regcfg.write_data;
  assign view_tenant             = regcfg.view_tenant;
  assign regcfg.view_cfg         = view_cfg;
  assign regcfg.view_level       = view_level;

  assign events.trap_valid       = trap_valid;
  assign events.trap_tenant      = trap_tenant;
  assign events.count_valid      = count_valid;
  assign events.count_tenant     = count_tenant;
  assign events.deny_valid       = deny_valid;
  assign events.deny_tenant      = deny_tenant;
  assign events.intake_stale     = intake_stale;
  assign events.rmw_stray        = rmw_stray;
  assign events.seq_stale        = seq_stale;
  assign events.seq_unexpected   = seq_unexpected;
  assign events.local_stale      = local_stale;
  assign events.local_unexpected = local_unexpected;
  assign events.abort_valid      = abort_valid;
  assign events.abort_cause      = abort_cause;
  assign events.error_valid      = error_valid;
  assign events.error_entry      = error_entry;
  assign events.error_more       = error_more;
  assign events.error_fill       = error_fill;
  assign events.error_abort      = error_abort;

  assign budget.grant_valid      = grant_valid;
  assign budget.grant_tenant     = grant_tenant;
  assign budget.tenure_valid     = tenure_valid;
  assign budget.tenure_tenant    = tenure_tenant;
  assign budget.tenure_cycles    = tenure_cycles;

  assign linkstat.replay_valid   = replay_valid;
  assign linkstat.replay_socket  = replay_socket;
  assign linkstat.replay_type    = replay_type;
  assign linkstat.replay_epoch   = replay_epoch;
  assign linkstat.round_valid    = '0;
  assign linkstat.round_type     = '{default: MsgLockReq};
  assign linkstat.round_epoch    = '0;
  assign linkstat.link_up        = link_up;
  assign linkstat.link_down      = link_down;
  assign linkstat.send_room      = '0;
  assign linkstat.send_credits   = '0;

  pls_csr u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .timers        (timers),
      .policy        (policy),
      .regcfg        (regcfg),
      .events        (events),
      .budget        (budget),
      .linkstat      (linkstat),
      .far_rsp_taken (far_rsp_taken),
      .far_rsp_status(far_rsp_status),
      .irq           (irq)
  );

endmodule
