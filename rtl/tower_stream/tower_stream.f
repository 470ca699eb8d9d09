rtl/tower_stream/dbk_tower_stream.sv
