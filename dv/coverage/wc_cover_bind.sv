// Cover points on every wc_gptp of a coverage build
bind wc_gptp wc_cover_points #(.CFG(CFG)) cover_points (.*);
