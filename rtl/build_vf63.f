-F ebl_hif.f
-GNUM_VFS=63
