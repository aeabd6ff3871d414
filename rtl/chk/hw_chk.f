hw_chk_rd.v
hw_chk_pack.v
hw_chk_walk.v
hw_chk.v
