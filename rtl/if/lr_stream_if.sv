// Valid and ready stream carrying one payload of type T per transfer.
interface lr_stream_if #(
    parameter type T = logic
);
  logic valid;
  logic ready;
  T     data;

  modport source(output valid, output data, input ready);
  modport sink(input valid, input data, output ready);
  modport monitor(input valid, input data, input ready);
endinterface
