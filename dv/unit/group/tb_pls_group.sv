`timescale 1ns / 1ps

module tb_pls_group;
  import pls_pkg::*;

  localparam int unsigned NumSockets = 8;

  if (MaxSockets != NumSockets) begin : g_bad_build
    $error("tb_pls_group: build with +define+PLS_MAX_SOCKETS=8");
  end

  `include "tb_group_bench.svh"

endmodule
