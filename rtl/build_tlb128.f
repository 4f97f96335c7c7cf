-F ebl_hif.f
-GTLB_ENTRIES=128
