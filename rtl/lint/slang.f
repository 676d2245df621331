-Wextra

// every case keeps a default arm, so an encoding that cannot occur still reaches a safe state
-Wno-case-redundant-default

// a cast that restates its type is left where it marks the width of an expression on purpose
-Wno-useless-cast

// the macro models are simulation code, read only to declare the macros
--suppress-warnings rtl/lib/sram/*
