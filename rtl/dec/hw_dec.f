hw_dec.v
