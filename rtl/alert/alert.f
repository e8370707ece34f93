// top: mgd_alert_dma
rtl/alert/mgd_alert_capture.sv
rtl/alert/mgd_alert_queue.sv
rtl/alert/mgd_alert_writer.sv
rtl/alert/mgd_alert_coalesce.sv
rtl/alert/mgd_alert_dma.sv
