// Home memory contents and the reference image of every line
class tb_memory;
  tb_env env;
  line_t actual[line_addr_t];  // what the home models hold
  line_t golden[line_addr_t];  // latest value in coherence order
  bit poisoned[line_addr_t];

  function new(tb_env env);
    this.env = env;
  endfunction

  function line_t read_actual(line_addr_t line);
    if (!actual.exists(line)) actual[line] = tb_initial_line(line);
    return actual[line];
  endfunction

  function void write_actual(line_addr_t line, line_t data, line_be_t byte_en);
    actual[line] = tb_line_merge(read_actual(line), data, byte_en);
  endfunction

  function line_t coherent_value(line_addr_t line);
    if (!golden.exists(line)) golden[line] = tb_initial_line(line);
    return golden[line];
  endfunction

  function void write_golden(line_addr_t line, line_t data, line_be_t byte_en);
    golden[line] = tb_line_merge(coherent_value(line), data, byte_en);
  endfunction

  function void cluster_store(line_addr_t line, line_t data, node_t node);
    golden[line] = data;
    env.model.note_write(line, node);
  endfunction
endclass
