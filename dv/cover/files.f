ebl_cover_hif.sv
ebl_cover_cpl.sv
ebl_cover_credit.sv
ebl_cover_walk.sv
ebl_cover_tags.sv
