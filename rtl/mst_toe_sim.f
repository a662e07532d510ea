-F mst_toe.f
-F common/macro_models.f
