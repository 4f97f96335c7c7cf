-F ebl_hif.f
-GNUM_TAGS=128
-GRDBUF_BYTES=32768
