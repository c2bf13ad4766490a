rtl/ingest/nsp_ingest_pkg.sv
rtl/ingest/nsp_ingest_parser.sv
rtl/ingest/nsp_ingest_check.sv
rtl/ingest/nsp_ingest_distance.sv
rtl/ingest/nsp_ingest_window.sv
rtl/ingest/nsp_ingest_release.sv
rtl/ingest/nsp_ingest_store.sv
rtl/ingest/nsp_ingest_output.sv
rtl/ingest/nsp_ingest_frame.sv
rtl/ingest/nsp_ingest_counters.sv
rtl/ingest/nsp_ingest_events.sv
rtl/ingest/nsp_ingest.sv
