+define+HS_CFG_FORMAL
-f rtl/hs_llc.f
