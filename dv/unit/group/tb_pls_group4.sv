`timescale 1ns / 1ps

module tb_pls_group4;
  import pls_pkg::*;

  localparam int unsigned NumSockets = 4;

  if (MaxSockets != NumSockets) begin : g_bad_build
    $error("tb_pls_group4: build without PLS_MAX_SOCKETS");
  end

  `include "tb_group_bench.svh"

endmodule
