dv/checkers/kntb_stream_checker.sv
dv/checkers/kntb_top_checker.sv
dv/checkers/kntb_containment_checker.sv
