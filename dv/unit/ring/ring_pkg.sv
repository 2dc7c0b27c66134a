// Types shared by the ring testbench and its models.
package ring_pkg;

  import slx_pkg::*;

  typedef struct packed {
    logic [31:0] ctx;
    logic [31:0] seq;
    logic [31:0] sq_index;
    logic [63:0] tag;
    slx_status_e status;
  } record_t;

endpackage
