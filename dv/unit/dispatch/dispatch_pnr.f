+define+MGD_CFG_PNR
-f dv/unit/dispatch/dispatch.f
