hw_hdr.v
