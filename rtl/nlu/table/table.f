gw_nlu_table_store.sv
gw_nlu_table.sv
