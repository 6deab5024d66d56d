dv/ingest/tb_ingest.sv
