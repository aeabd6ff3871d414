hw_chk.v
