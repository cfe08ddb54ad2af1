-GSYMBOLS=16
-GADC_SLICES=1
-GMLSE_BLOCK=16
-GACS_PER_STAGE=1
-f rtl/hrx_files.f
