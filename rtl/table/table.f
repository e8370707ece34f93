// top: mgd_table_manager
rtl/table/mgd_table_image_pkg.sv
rtl/table/mgd_table_manager.sv
