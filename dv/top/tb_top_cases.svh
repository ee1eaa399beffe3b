// Top-level requirement cases
