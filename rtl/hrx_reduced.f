-GSYMBOLS=16
-GADC_SLICES=16
-GMLSE_BLOCK=8
-GACS_PER_STAGE=1
-f rtl/hrx_files.f
