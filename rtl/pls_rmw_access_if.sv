// Line accesses of the executor, between its sequencing and its access engine.
interface pls_rmw_access_if;
  import pls_pkg::*;

  // FIRST READ
  // Given in the cycle the operation is accepted, before its registers load
  logic            start;
  logic            start_issue;  // the first read goes out, the operation was not refused
  logic            start_line;  // line of the pair read first
  mem_attr_e       start_attr;
  paddr_t          start_addr;
  line_be_t        start_be;
  tenant_t         start_tenant;

  // OPERATION LINES
  paddr_t    [1:0] line_addr;  // line 0 holds the operand's first byte
  mem_attr_e [1:0] attr;
  line_be_t  [1:0] byte_en;
  tenant_t         tenant;
  operand_t        new_value;

  // LATER ACCESSES
  logic            load;
  access_e         load_kind;
  logic            load_line;

  // PROGRESS
  logic            req_free;  // the request register can take a load
  logic            quiet;  // no access outstanding or waiting to go out
  logic      [1:0] read_done;
  logic      [1:0] read_expired;
  logic      [1:0] write_done;
  logic      [1:0] confirm_done;
  logic            read_poison;  // a read came back poisoned or without data
  logic            debt;
  logic            expire;  // the timed MMIO access expired
  operand_t        old_value;

  // COMMIT DEADLINE
  logic            grant_load;  // a Grant naming this socket was delivered
  timer_t          grant_limit;  // its hold limit
  logic            commit_open;  // an access loaded now is offered before the deadline

  // REPORTS
  logic      [1:0] stray;
  logic            expired_valid;
  paddr_t          expired_addr;

  modport seq(
      output start,
      output start_issue,
      output start_line,
      output start_attr,
      output start_addr,
      output start_be,
      output start_tenant,
      output line_addr,
      output attr,
      output byte_en,
      output tenant,
      output new_value,
      output load,
      output load_kind,
      output load_line,
      output grant_load,
      output grant_limit,
      input req_free,
      input quiet,
      input read_done,
      input read_expired,
      input write_done,
      input confirm_done,
      input read_poison,
      input debt,
      input expire,
      input old_value,
      input commit_open,
      input stray,
      input expired_valid,
      input expired_addr
  );
  modport engine(
      input start,
      input start_issue,
      input start_line,
      input start_attr,
      input start_addr,
      input start_be,
      input start_tenant,
      input line_addr,
      input attr,
      input byte_en,
      input tenant,
      input new_value,
      input load,
      input load_kind,
      input load_line,
      input grant_load,
      input grant_limit,
      output req_free,
      output quiet,
      output read_done,
      output read_expired,
      output write_done,
      output confirm_done,
      output read_poison,
      output debt,
      output expire,
      output old_value,
      output commit_open,
      output stray,
      output expired_valid,
      output expired_addr
  );
endinterface
