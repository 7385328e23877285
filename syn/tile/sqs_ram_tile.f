../../rtl/sqs_ram_1r1w.sv
sqs_ram_tile.sv
