-f dv/lint/tme_mlse_flat.f
dv/checkers/tme_mlse_checker.sv
dv/checkers/tme_mlse_lane_checker.sv
dv/checkers/tme_mlse_cover.sv
dv/tb/tb_tme_mlse.sv
