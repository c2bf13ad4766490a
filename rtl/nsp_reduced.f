+define+NSP_REDUCED
-f rtl/nsp.f
