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

  localparam int unsigned PacketBits = 7;  // words of one key packet, up to 3*FW
  localparam int unsigned FieldBeatBits = 6;

  // a full result slot, as the writer and the key drain see it
  typedef struct packed {
    cpl_entry_t entry;
    logic write;  // result goes to memory
    logic [slx_axi_pkg::AddrBits-1:0] res_addr;
    logic [FieldBeatBits-1:0] field_beats;
    logic three;  // three fields (XGCD), else one (INV)
    logic key_id_valid;
    logic [KeyIdBits-1:0] key_id;
    slx_status_e key_status;  // full status, operand-derived ones included
    logic key_data;  // the slot holds result fields
    logic [PacketBits-1:0] key_words;
  } slot_info_t;

  // status as reported in the record
  function automatic slx_status_e cpl_record_status(input slx_status_e status, input logic secret);
    if (secret && (status == ST_NOT_INVERTIBLE || status == ST_ZERO_OPERAND ||
                   status == ST_RANGE_ERROR)) begin
      return ST_DONE;
    end
    return status;
  endfunction

endpackage
