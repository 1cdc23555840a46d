interface nt_enq_if;
  import nt_pkg::*;

  logic                                   valid;
  port_mask_t                             dest;
  logic       [MAX_DEST-1:0][CLASS_W-1:0] tclass;
  desc_t                                  desc;

  modport source(output valid, dest, tclass, desc);
  modport sink(input valid, dest, tclass, desc);
  modport monitor(input valid, dest, tclass, desc);
endinterface
