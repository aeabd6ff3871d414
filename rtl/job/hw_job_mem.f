hw_job_rr.v
hw_job_slice.v
hw_job_rd_req.v
hw_job_rd_land.v
hw_job_rd.v
hw_job_wbuf.v
hw_job_wmux.v
hw_job_wr.v
