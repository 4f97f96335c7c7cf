ebl_cover_hif.sv
ebl_cover_cpl.sv
ebl_cover_credit.sv
ebl_cover_walk.sv
ebl_cover_tags.sv
ebl_cover_mmio.sv
ebl_cover_itags.sv
ebl_cover_nbr.sv
ebl_cover_tagreq.sv
