rtl/ladder/nsp_ladder_buffer.sv
rtl/ladder/nsp_ladder_events.sv
rtl/ladder/nsp_ladder.sv
