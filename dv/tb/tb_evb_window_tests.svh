// Header ID window tests
