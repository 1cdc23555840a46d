rtl/pipe/nt_classify.sv
