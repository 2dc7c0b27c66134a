// Types shared by the completion writer and its reorder storage.
package slx_cpl_pkg;

  import slx_pkg::*;

  // a completion on its way to the ring, with its routing fields
  typedef struct packed {
    logic [CtxBits-1:0] ctx;
    logic [IndexBits-1:0] seq;
    logic irq;  // descriptor asked for an interrupt at once
    slx_record_t record;  // phase filled in when the record is posted
  } cpl_entry_t;

  // status as reported in the record
  function automatic slx_status_e cpl_record_status(input slx_status_e status, input logic secret);
    if (secret && (status == ST_NOT_INVERTIBLE || status == ST_ZERO_OPERAND ||
                   status == ST_RANGE_ERROR)) begin
      return ST_DONE;
    end
    return status;
  endfunction

endpackage
