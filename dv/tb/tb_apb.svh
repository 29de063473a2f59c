// APB4 master on the register port of each copy
class tb_apb;
  tb_env env;
  int unsigned wait_limit = 8;  // cycles of access phase before the driver gives up
  int unsigned transfers = 0;

  function new(tb_env env);
    this.env = env;
  endfunction

  // One transfer, setup then access. A call made in the cycle a transfer ends
  // follows it back to back.
  task access (int unsigned socket, bit write, int unsigned addr, logic [31:0] wdata,
               logic [3:0] strb, output logic [31:0] rdata, output bit error);
    virtual tb_socket_if v;
    int unsigned waited;
    v = env.vif[socket];

    // SETUP
    v.psel = 1'b1;
    v.penable = 1'b0;
    v.pwrite = write;
    v.paddr = ApbAddrW'(addr);
    v.pwdata = write ? wdata : $urandom();
    v.pstrb = write ? strb : 4'h0;
    v.pprot = 3'($urandom_range(7));
    env.wait_cycles(1);

    // ACCESS
    v.penable = 1'b1;
    waited = 0;
    do begin
      env.wait_cycles(1);
      waited++;
    end while (!v.apb_done_q && waited < wait_limit);
    rdata = v.prdata_q;
    error = v.pslverr_q;
    v.psel = 1'b0;
    v.penable = 1'b0;
    if (!v.apb_done_q) begin
      env.error($sformatf(
                "APB %s of %03h on socket %0d not answered in %0d cycles",
                write ? "write" : "read",
                addr,
                socket,
                wait_limit
                ));
      rdata = 'x;
      error = 1'b1;
      return;
    end
    transfers++;
  endtask

  task write(int unsigned socket, int unsigned addr, logic [31:0] data, output bit error,
             input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    access (socket, 1'b1, addr, data, strb, unused, error);
  endtask

  task read(int unsigned socket, int unsigned addr, output logic [31:0] data, output bit error);
    access (socket, 1'b0, addr, '0, 4'h0, data, error);
  endtask

  // Accesses that must succeed
  task write_ok(int unsigned socket, int unsigned addr, logic [31:0] data);
    bit error;
    write(socket, addr, data, error);
    if (error) env.error($sformatf("APB write of %03h on socket %0d got PSLVERR", addr, socket));
  endtask

  task read_ok(int unsigned socket, int unsigned addr, output logic [31:0] data);
    bit error;
    read(socket, addr, data, error);
    if (error) env.error($sformatf("APB read of %03h on socket %0d got PSLVERR", addr, socket));
  endtask
endclass
