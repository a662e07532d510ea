mst_tmpl_rules.v
mst_tmpl_desc.v
mst_tmpl_rows.v
mst_tmpl_meta.v
mst_tmpl_store.v
