dv/coverage/wc_cover_line.sv
dv/coverage/wc_cover_points.sv
dv/coverage/wc_cover_bind.sv
