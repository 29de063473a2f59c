// Request payload and cluster masks shared by the intake's front end and lock table.
package pls_intake_pkg;
  import pls_pkg::*;

  // Request fields kept in the payload RAM
  typedef struct packed {
    mem_attr_e attr;
    mem_attr_e attr_hi;
    paddr_t    addr;
    node_t     src;
    tag_t      tag;
    amo_op_e   amo;
    amo_size_e size;
    operand_t  operand;
    operand_t  compare;
    tenant_t   tenant;
    page_num_t page_hi;
  } payload_t;

  localparam int unsigned PayloadW = $bits(payload_t);

  typedef logic [NumClusters-1:0] cluster_mask_t;

  function automatic cluster_mask_t lowest_one(cluster_mask_t request);
    return request & (~request + cluster_mask_t'(1));
  endfunction

  function automatic cluster_t index_of(cluster_mask_t onehot);
    cluster_t index = '0;
    for (int i = 0; i < NumClusters; i++) begin
      if (onehot[i]) begin
        index |= cluster_t'(i);
      end
    end
    return index;
  endfunction

endpackage
