project = "Fussen-TBR"
root_doc = "index"
exclude_patterns = ["_build"]
