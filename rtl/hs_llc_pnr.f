+define+HS_CFG_PNR
-f rtl/hs_llc.f
