-F hw_job_mem.f
hw_job.v
