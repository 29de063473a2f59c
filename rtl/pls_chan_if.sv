// Valid/ready channel carrying one flit type.
interface pls_chan_if #(
    parameter type T = logic
);
  logic valid;
  logic ready;
  T     flit;

  modport tx(output valid, output flit, input ready);
  modport rx(input valid, input flit, output ready);
  modport mon(input valid, input flit, input ready);
endinterface
