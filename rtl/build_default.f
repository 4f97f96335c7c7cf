-F ebl_hif.f
