hw_dec_seq.v
hw_dec_route_level.v
hw_dec_route.v
hw_dec_patch_pack.v
hw_dec_patch.v
hw_dec_merge.v
hw_dec_delta_level.v
hw_dec_delta_run.v
hw_dec_delta.v
hw_dec_check.v
hw_dec_queue.v
hw_dec.v
