hw_hdr_window.v
hw_hdr_varint.v
hw_hdr_head.v
hw_hdr_fields.v
hw_hdr_parse.v
hw_hdr_unpack.v
hw_hdr_patch.v
hw_hdr_rbuf.v
hw_hdr.v
