mst_session_table.v
