mst_tmpl_rules.v
mst_tmpl_store.v
