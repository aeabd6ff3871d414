+incdir+include
-F lib/hw_lib.f
-F job/hw_job.f
-F chk/hw_chk.f
-F inf/hw_inf.f
-F stg/hw_stg.f
-F hdr/hw_hdr.f
-F dec/hw_dec.f
-F flt/hw_flt.f
hw_orc.v
