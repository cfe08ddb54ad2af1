-GSYMBOLS=144
-GADC_SLICES=48
-GMLSE_BLOCK=24
-GACS_PER_STAGE=1
-f rtl/hrx_files.f
