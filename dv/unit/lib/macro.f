+define+PDC_ASAP7_MACROS
