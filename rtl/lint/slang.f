// a width cast that changes nothing in one build is needed in the other or
// under another parameter value
-Wno-useless-cast

// a default item under unique case gives invalid encodings a defined outcome
// in synthesis, and unique still checks for overlapping items
-Wno-case-redundant-default
