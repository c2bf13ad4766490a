rtl/ladder/nsp_ladder.sv
