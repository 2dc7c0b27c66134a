// Descriptor field checks in the order the status codes rank them.
module slx_ring_check
  import slx_pkg::*;
#(
    parameter int unsigned W = 1024
) (
    input  slx_desc_t   desc_i,
    output slx_status_e status_o
);

  localparam int unsigned SizeBits = 12;  // bytes of a buffer at the largest field width
  localparam int unsigned WidthMin = 64;

  logic reserved_set;
  logic bad_opcode;
  logic bad_width;
  logic bad_buffer;
  logic misaligned;
  logic short_buffer;
  logic [SizeBits-1:0] operand_bytes;
  logic [SizeBits-1:0] field_bytes;
  logic [SizeBits-1:0] result_bytes;
  logic [SizeBits:0] width_ext;

  // FIELD CHECKS
  assign reserved_set = (desc_i.reserved_ctl != '0) || (desc_i.reserved_ctl_hi != '0) ||
                        (desc_i.reserved_hi != '0);

  assign bad_opcode = (desc_i.opcode != OP_XGCD) && (desc_i.opcode != OP_INV);

  assign bad_width = (desc_i.width < WidthBits'(WidthMin)) || (32'(desc_i.width) > W);

  // BUFFER SIZES
  // Sizes are whole 16-byte beats: ceil(w / 128) for an operand, ceil((w + 2) / 128) for a field.
  assign width_ext = {1'b0, desc_i.width};
  assign operand_bytes = SizeBits'((width_ext + (SizeBits + 1)'(127)) >> 7) << 4;
  assign field_bytes = SizeBits'((width_ext + (SizeBits + 1)'(129)) >> 7) << 4;
  assign result_bytes = (desc_i.opcode == OP_INV) ? field_bytes : (field_bytes << 1) + field_bytes;

  assign misaligned = (desc_i.a_addr[3:0] != '0) || (desc_i.b_addr[3:0] != '0) ||
                      (desc_i.res_addr[3:0] != '0);

  // A zero length is short as well, because every size is at least one beat.
  assign short_buffer = (desc_i.a_len < 32'(operand_bytes)) ||
                        (desc_i.b_len < 32'(operand_bytes)) ||
                        (desc_i.res_len < 32'(result_bytes));

  // Secret jobs ignore their address and length fields.
  assign bad_buffer = !desc_i.secret && (misaligned || short_buffer);

  logic unused_fields;
  assign unused_fields = ^{desc_i.key_handle, desc_i.tag, desc_i.irq, desc_i.ct};

  // FIRST FAILING CHECK
  always_comb begin
    if (reserved_set) status_o = ST_RESERVED_SET;
    else if (bad_opcode) status_o = ST_BAD_OPCODE;
    else if (bad_width) status_o = ST_BAD_WIDTH;
    else if (bad_buffer) status_o = ST_BAD_BUFFER;
    else status_o = ST_DONE;
  end

endmodule
