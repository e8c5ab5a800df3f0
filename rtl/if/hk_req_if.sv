// ============================================================================
// hk_req_if.sv  New requests from ingress to the trackers
// ============================================================================

// One request per cycle. bad marks a wrong slice or a bad opcode: the request
// is answered with an error Comp and takes no tracker.
interface hk_req_if;
  import hk_pkg::*;

  logic      valid;
  logic      ready;
  flit_hdr_t hdr;
  opnd_t     opnd;
  logic      bad;

  modport src(output valid, output hdr, output opnd, output bad, input ready);
  modport dst(input valid, input hdr, input opnd, input bad, output ready);
  modport mon(input valid, input hdr, input opnd, input bad, input ready);
endinterface
