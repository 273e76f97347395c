// Ownership and progress checker in the allocator
bind kz_allocator kz_allocator_checker u_owner_checker (.*);
