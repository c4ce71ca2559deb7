// Header ID window test processes
