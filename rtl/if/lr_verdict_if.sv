// Segment verdict request from the sweep sequencer to the error monitor.
interface lr_verdict_if;
  import lr_pkg::*;

  logic       req;
  seg_state_t seg;
  logic       ack;
  verdict_e   verdict;

  modport requester(output req, output seg, input ack, input verdict);
  modport judge(input req, input seg, output ack, output verdict);
endinterface
